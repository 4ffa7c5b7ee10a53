# lint build rules.
