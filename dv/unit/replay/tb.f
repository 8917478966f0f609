rtl/srr_pkg.sv
rtl/srr_device_replay.sv
rtl/sva/srr_device_replay_checker.sv
rtl/sva/srr_device_replay_bind.sv
dv/unit/replay/srr_device_replay_tb.sv
