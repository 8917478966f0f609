`verilator_config

// The upset sites force flipped values into these flops for one moment, which Verilator
// reports as a second driver next to the block's own always_ff
lint_off -rule MULTIDRIVEN -file "*rtl/srr_journal_tags.sv" -match "*_field_q*"
lint_off -rule MULTIDRIVEN -file "*rtl/srr_checkpoint_file.sv" -match "*slot_q*"

// The bench sets the reset synchronizer output high at time 0, just before it asserts the reset
lint_off -rule MULTIDRIVEN -file "*rtl/srr_reset_sync.sv" -match "*second_q*"
