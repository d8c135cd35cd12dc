// default build: no overrides
