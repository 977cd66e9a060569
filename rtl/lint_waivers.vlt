`verilator_config
// The package holds every layout constant of the specification; some are used only by software and the testbench
lint_off -rule UNUSEDPARAM -file "*rtl/common/arr_pkg.sv"
// The synchronizer chain is cleared asynchronously and shifts synchronously by design
lint_off -rule SYNCASYNCNET -file "*rtl/common/arr_reset_sync.sv"
// The scheduler's bound checkers use its reset in disable iff, which Verilator counts as a synchronous use of the net
lint_off -rule SYNCASYNCNET -file "*rtl/sched/arr_sched_decode.sv"
// The PKA packages list every routine entry, size and limit; the job front end and the testbench use some of them
lint_off -rule UNUSEDPARAM -file "*rtl/pka/arr_pka_ucode_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/pka/arr_pka_pkg.sv"
// The PKA's bound checkers use its reset in disable iff, which Verilator counts as a synchronous use of the net
lint_off -rule SYNCASYNCNET -file "*rtl/pka/arr_pka_core.sv"
lint_off -rule SYNCASYNCNET -file "*rtl/pka/arr_pka.sv"
