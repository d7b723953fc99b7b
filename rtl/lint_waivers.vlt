`verilator_config
// Pass and capture status outputs serve the FFT testbench and debug, and
// the top level has no use for them.
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/ga_acq.v" -match "*'cap_busy'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/ga_acq.v" -match "*'fft_pass_done'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/ga_acq.v" -match "*'fft_pass_id'*"
