# formal/hang_mon build rules.
