rtl/srr_pkg.sv
rtl/srr_hsiao_pkg.sv
rtl/srr_hsiao_enc.sv
rtl/srr_hsiao_dec.sv
dv/unit/hsiao/srr_hsiao_code_check.sv
dv/unit/hsiao/srr_hsiao_tb.sv
