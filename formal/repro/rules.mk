# formal/repro build rules.
