// Top-level tests: replication, elimination, registers and rate
