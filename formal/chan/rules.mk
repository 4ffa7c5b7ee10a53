# formal/chan build rules.
