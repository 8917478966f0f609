rtl/srr_pkg.sv
rtl/srr_hsiao_pkg.sv
rtl/srr_hsiao_enc.sv
rtl/srr_hsiao_dec.sv
rtl/srr_clock_gate.sv
rtl/srr_checkpoint_file.sv
rtl/srr_checkpoint_stream.sv
rtl/srr_checkpoint.sv
rtl/sva/srr_checkpoint_checker.sv
rtl/sva/srr_checkpoint_bind.sv
dv/unit/checkpoint/srr_checkpoint_tb.sv
