// Top-level tests: bank sleep, slice clock enables and mutant catchers
