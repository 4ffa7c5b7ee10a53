# formal/eqy build rules.
