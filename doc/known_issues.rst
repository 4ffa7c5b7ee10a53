Known issues
============

One line and a reason each: failing tests, missed targets, features not yet built.

- L_RG at NREQ 2 and 3 is an upper bound; that it is reached is not shown (the derivation's
  scenario needs a third channel).
