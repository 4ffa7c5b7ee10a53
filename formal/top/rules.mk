# formal/top build rules.
