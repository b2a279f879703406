`verilator_config

// Each coverage_off entry below takes lines out of the measured figures and
// needs the reason on the comment line above it. There are none at present.
