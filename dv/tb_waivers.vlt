`verilator_config

// Testbench code mixes 32-bit integers, 48-bit addresses and 64-bit memory
// words on purpose. The RTL itself is held to width rules by make lint.
lint_off -rule WIDTHEXPAND -file "*dv/*"
lint_off -rule WIDTHTRUNC -file "*dv/*"
