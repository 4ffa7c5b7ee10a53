# tb/top build rules.
