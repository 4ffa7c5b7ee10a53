# formal/arb build rules.
