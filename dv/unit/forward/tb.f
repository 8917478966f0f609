rtl/srr_pkg.sv
rtl/srr_ready_after_reset.sv
rtl/srr_hsiao_pkg.sv
rtl/srr_hsiao_enc.sv
rtl/srr_hsiao_dec.sv
rtl/srr_forward_select.sv
rtl/srr_forward_bank.sv
rtl/srr_forward_memory.sv
rtl/srr_forward.sv
rtl/sva/srr_forward_checker.sv
rtl/sva/srr_forward_bind.sv
dv/unit/forward/srr_forward_tb.sv
