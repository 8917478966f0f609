// Journal word ownership checker binding

// The stages are select, read, merge and write, the stores that have made their decision
bind srr_journal srr_journal_owner_checker #(
    .JournalDepth(JournalDepth)
) u_journal_owner_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .mode_i(mode_q),
    .tags_i(journal_tags_o),
    .stage_valid_i({
      write_q.valid, u_insert.merge_q.valid, u_insert.read_q.valid, u_insert.select_q.valid
    }),
    .stage_allocate_i({
      write_q.allocate,
      u_insert.merge_q.allocate,
      u_insert.read_q.allocate,
      u_insert.select_q.allocate
    }),
    .stage_ring_i({
      write_q.ring, u_insert.merge_q.ring, u_insert.read_q.ring, u_insert.select_q.ring
    }),
    .stage_word_addr_i({
      write_q.info.word_addr,
      u_insert.merge_q.info.word_addr,
      u_insert.read_q.info.word_addr,
      u_insert.select_q.info.word_addr
    })
);
