# tb/hang build rules.
