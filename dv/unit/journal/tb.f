rtl/srr_pkg.sv
rtl/srr_hsiao_pkg.sv
rtl/srr_hsiao_enc.sv
rtl/srr_hsiao_dec.sv
rtl/srr_ram_1p.sv
rtl/srr_clock_gate.sv
rtl/srr_journal_ring.sv
rtl/srr_journal_status.sv
rtl/srr_journal_tag_reduce.sv
rtl/srr_journal_tags.sv
rtl/srr_journal_inflight.sv
rtl/srr_journal_insert.sv
rtl/srr_journal_bank.sv
rtl/srr_journal_repair.sv
rtl/srr_tag_selftest.sv
rtl/srr_journal.sv
rtl/sva/srr_journal_checker.sv
rtl/sva/srr_journal_bind.sv
rtl/sva/srr_tag_selftest_checker.sv
rtl/sva/srr_tag_selftest_bind.sv
rtl/sva/srr_journal_owner_checker.sv
rtl/sva/srr_journal_owner_bind.sv
dv/unit/journal/srr_journal_tb.sv
