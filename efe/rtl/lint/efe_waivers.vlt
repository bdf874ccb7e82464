// ============================================================================
// efe_waivers.vlt : Verilator lint waivers
// ============================================================================

`verilator_config

// Units take the shared structs whole and read only the fields they need
lint_off -rule UNUSEDSIGNAL -file "*rtl/*" -match "Bits of signal are not used*"

// The sizes package also serves units and testbench code not in every build
lint_off -rule UNUSEDPARAM -file "*rtl/config/*"

// Shared widths and codes are declared once for every unit, not all of which use each
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/efe_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/predict/efe_predict_pkg.sv"

// Synchronizer stages are reset asynchronously and shift a constant in
lint_off -rule SYNCASYNCNET -file "*rtl/common/efe_reset_sync.sv"
