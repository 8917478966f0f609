`verilator_config

// The upset sites force flipped values into these flops for one moment, which Verilator
// reports as a second driver next to the block's own always_ff
lint_off -rule MULTIDRIVEN -file "*rtl/srr_journal_tags.sv" -match "*_field_q*"
lint_off -rule MULTIDRIVEN -file "*rtl/srr_checkpoint_file.sv" -match "*slot_q*"
