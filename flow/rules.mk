# flow build rules.
