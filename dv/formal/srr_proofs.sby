[tasks]
fifo
skid
pending
ring

[options]
mode prove
depth 10

[engines]
abc pdr

[script]
fifo: read_slang -D FORMAL -I . srr_formal_defs.svh srr_core_port_fifo.sv srr_formal_tracker.sv srr_fifo_formal.sv --top srr_fifo_formal
skid: read_slang -D FORMAL -I . srr_formal_defs.svh srr_mem_port_skid.sv srr_formal_tracker.sv srr_skid_formal.sv --top srr_skid_formal
pending: read_slang -D FORMAL -I . srr_pkg.sv srr_commit_pending_queue.sv srr_formal_tracker.sv srr_pending_formal.sv --top srr_pending_formal
ring: read_slang -D FORMAL -I . srr_pkg.sv srr_journal_ring.sv srr_ring_formal.sv --top srr_ring_formal
fifo: prep -top srr_fifo_formal
skid: prep -top srr_skid_formal
pending: prep -top srr_pending_formal
ring: prep -top srr_ring_formal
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
