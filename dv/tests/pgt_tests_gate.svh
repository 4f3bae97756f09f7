// Top-level tests: gates, hold, preemption and low-power idle
