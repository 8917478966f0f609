rtl/srr_pkg.sv
rtl/srr_hsiao_pkg.sv
rtl/srr_hsiao_dec.sv
rtl/srr_hsiao_enc.sv
rtl/srr_clock_gate.sv
rtl/srr_drain_lane.sv
rtl/srr_drain.sv
rtl/srr_mem_port_skid.sv
rtl/srr_mem_port.sv
rtl/sva/srr_drain_checker.sv
rtl/sva/srr_drain_bind.sv
rtl/sva/srr_drain_order_checker.sv
rtl/sva/srr_drain_order_bind.sv
rtl/sva/srr_mem_port_checker.sv
rtl/sva/srr_mem_port_bind.sv
dv/unit/drain/srr_drain_tb_journal.sv
dv/unit/drain/srr_drain_tb_memory.sv
dv/unit/drain/srr_drain_tb.sv
