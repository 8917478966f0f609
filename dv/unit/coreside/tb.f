rtl/srr_pkg.sv
rtl/srr_ready_after_reset.sv
rtl/srr_core_port_fifo.sv
rtl/srr_device_replay.sv
rtl/srr_core_port.sv
rtl/srr_request_compare.sv
rtl/srr_lockstep_axi.sv
rtl/srr_commit_pending_queue.sv
rtl/srr_commit_compare.sv
rtl/srr_commit_if.sv
rtl/sva/srr_core_port_checker.sv
rtl/sva/srr_core_port_bind.sv
rtl/sva/srr_device_replay_checker.sv
rtl/sva/srr_device_replay_bind.sv
rtl/sva/srr_lockstep_axi_checker.sv
rtl/sva/srr_lockstep_axi_bind.sv
rtl/sva/srr_commit_if_checker.sv
rtl/sva/srr_commit_if_bind.sv
dv/unit/coreside/srr_coreside_master.sv
dv/unit/coreside/srr_coreside_tb.sv
