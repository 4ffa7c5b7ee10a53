# tb/arb build rules.
