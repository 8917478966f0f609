[tasks]
fifo unbounded
skid unbounded
pending unbounded
ring unbounded
journal_lockstep bounded journal_rtl journal journal_bmc
journal_split bounded journal_rtl journal journal_bmc
journal_wrap bounded journal_rtl journal journal_bmc
journal_wrap_cover cover journal_rtl journal journal_wrap journal_cover
journal_lockstep_cover cover journal_rtl journal journal_lockstep journal_cover
journal_split_cover cover journal_rtl journal journal_split journal_cover
drain_lockstep bounded drain_rtl drain drain_bmc
drain_split bounded drain_rtl drain drain_bmc
drain_lockstep_cover cover drain_rtl drain drain_lockstep drain_cover
drain_split_cover cover drain_rtl drain drain_split drain_cover
recovery unbounded

[options]
unbounded: mode prove
unbounded: depth 10
bounded: mode bmc
cover: mode cover
journal_lockstep: depth 13
journal_split: depth 13
journal_wrap: depth 16
drain_lockstep: depth 13
drain_split: depth 14

[engines]
unbounded: abc pdr
journal_bmc: smtbmc boolector
journal_cover: smtbmc boolector
drain_bmc: btor btormc
drain_cover: smtbmc yices

[script]
fifo: read_slang -D FORMAL -I . srr_formal_defs.svh srr_core_port_fifo.sv srr_formal_tracker.sv srr_fifo_formal.sv --top srr_fifo_formal
skid: read_slang -D FORMAL -I . srr_formal_defs.svh srr_mem_port_skid.sv srr_formal_tracker.sv srr_skid_formal.sv --top srr_skid_formal
pending: read_slang -D FORMAL -I . srr_pkg.sv srr_commit_pending_queue.sv srr_formal_tracker.sv srr_pending_formal.sv --top srr_pending_formal
ring: read_slang -D FORMAL -I . srr_pkg.sv srr_journal_ring.sv srr_ring_formal.sv --top srr_ring_formal
journal_lockstep: read_slang -D FORMAL -G SplitMode=0 -I . srr_formal_defs.svh srr_pkg.sv srr_hsiao_pkg.sv srr_hsiao_enc_formal.sv srr_hsiao_dec_formal.sv srr_clock_gate_formal.sv srr_ram_1p_formal.sv srr_journal_tag_reduce.sv srr_journal_tags.sv srr_journal_ring.sv srr_journal_inflight.sv srr_journal_insert.sv srr_journal_status.sv srr_journal_bank.sv srr_journal_repair_formal.sv srr_tag_selftest.sv srr_journal.sv srr_journal_formal.sv --top srr_journal_formal
journal_split: read_slang -D FORMAL -G SplitMode=1 -I . srr_formal_defs.svh srr_pkg.sv srr_hsiao_pkg.sv srr_hsiao_enc_formal.sv srr_hsiao_dec_formal.sv srr_clock_gate_formal.sv srr_ram_1p_formal.sv srr_journal_tag_reduce.sv srr_journal_tags.sv srr_journal_ring.sv srr_journal_inflight.sv srr_journal_insert.sv srr_journal_status.sv srr_journal_bank.sv srr_journal_repair_formal.sv srr_tag_selftest.sv srr_journal.sv srr_journal_formal.sv --top srr_journal_formal
journal_wrap: read_slang -D FORMAL -G SplitMode=1 -G OneStorePort=1 -I . srr_formal_defs.svh srr_pkg.sv srr_hsiao_pkg.sv srr_hsiao_enc_formal.sv srr_hsiao_dec_formal.sv srr_clock_gate_formal.sv srr_ram_1p_formal.sv srr_journal_tag_reduce.sv srr_journal_tags.sv srr_journal_ring.sv srr_journal_inflight.sv srr_journal_insert.sv srr_journal_status.sv srr_journal_bank.sv srr_journal_repair_formal.sv srr_tag_selftest.sv srr_journal.sv srr_journal_formal.sv --top srr_journal_formal
drain_lockstep: read_slang -D FORMAL -G SplitMode=0 -I . srr_formal_defs.svh srr_pkg.sv srr_hsiao_dec_formal.sv srr_clock_gate_formal.sv srr_drain_lane.sv srr_drain.sv srr_drain_journal_model.sv srr_drain_formal.sv --top srr_drain_formal
drain_split: read_slang -D FORMAL -G SplitMode=1 -I . srr_formal_defs.svh srr_pkg.sv srr_hsiao_dec_formal.sv srr_clock_gate_formal.sv srr_drain_lane.sv srr_drain.sv srr_drain_journal_model.sv srr_drain_formal.sv --top srr_drain_formal
recovery: read_slang -D FORMAL -I . srr_formal_defs.svh srr_pkg.sv srr_hsiao_pkg.sv srr_hsiao_enc.sv srr_hsiao_dec.sv srr_sequencer_error_merge.sv srr_sequencer_context.sv srr_sequencer.sv srr_checkpoint_stream.sv srr_checkpoint_file_formal.sv srr_checkpoint.sv srr_recovery_formal.sv --top srr_recovery_formal
fifo: prep -top srr_fifo_formal
skid: prep -top srr_skid_formal
pending: prep -top srr_pending_formal
ring: prep -top srr_ring_formal
journal: prep -top srr_journal_formal
drain: prep -top srr_drain_formal
recovery: prep -top srr_recovery_formal
journal_rtl: flatten
drain_rtl: flatten
drain_rtl: formalff -declockgate
drain_rtl: opt -full
drain_rtl: opt_dff -sat
drain_rtl: opt_clean
journal_rtl: formalff -declockgate
journal_rtl: opt_clean
journal_rtl: formalff -ff2anyinit -setundef
recovery: flatten
async2sync

[files]
srr_formal_defs.svh
srr_formal_tracker.sv
fifo: srr_fifo_formal.sv
fifo: ../../rtl/srr_core_port_fifo.sv
skid: srr_skid_formal.sv
skid: ../../rtl/srr_mem_port_skid.sv
pending: srr_pending_formal.sv
pending: ../../rtl/srr_pkg.sv
pending: ../../rtl/srr_commit_pending_queue.sv
ring: srr_ring_formal.sv
ring: ../../rtl/srr_pkg.sv
ring: ../../rtl/srr_journal_ring.sv
journal_rtl: ../../rtl/srr_pkg.sv
recovery: ../../rtl/srr_pkg.sv
journal_rtl: ../../rtl/srr_hsiao_pkg.sv
recovery: ../../rtl/srr_hsiao_pkg.sv
journal_rtl: srr_hsiao_enc_formal.sv
journal_rtl: srr_hsiao_dec_formal.sv
journal_rtl: srr_clock_gate_formal.sv
journal_rtl: srr_journal_repair_formal.sv
journal_rtl: ../../rtl/srr_journal_tag_reduce.sv
journal_rtl: ../../rtl/srr_journal_tags.sv
journal_rtl: ../../rtl/srr_journal_ring.sv
journal_rtl: ../../rtl/srr_journal_inflight.sv
journal_rtl: ../../rtl/srr_journal_insert.sv
journal_rtl: ../../rtl/srr_journal_status.sv
journal_rtl: ../../rtl/srr_journal_bank.sv
journal_rtl: ../../rtl/srr_tag_selftest.sv
journal_rtl: ../../rtl/srr_journal.sv
journal: srr_ram_1p_formal.sv
journal: srr_journal_formal.sv
drain: ../../rtl/srr_drain_lane.sv
drain: ../../rtl/srr_drain.sv
drain: srr_drain_journal_model.sv
drain: srr_hsiao_dec_formal.sv
drain: srr_clock_gate_formal.sv
drain: ../../rtl/srr_pkg.sv
drain: srr_drain_formal.sv
recovery: ../../rtl/srr_hsiao_enc.sv
recovery: ../../rtl/srr_hsiao_dec.sv
recovery: ../../rtl/srr_sequencer_error_merge.sv
recovery: ../../rtl/srr_sequencer_context.sv
recovery: ../../rtl/srr_sequencer.sv
recovery: ../../rtl/srr_checkpoint_stream.sv
recovery: ../../rtl/srr_checkpoint.sv
recovery: srr_checkpoint_file_formal.sv
recovery: srr_recovery_formal.sv
