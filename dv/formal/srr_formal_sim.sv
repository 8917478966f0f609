// Formal harnesses on random stimulus

module srr_formal_sim;
  import srr_pkg::*;

  localparam int unsigned Cycles = 200000;

  logic                          clk;
  // Start the reset high, so that asserting it at time 0 is a falling edge. A random initial low
  // would leave every asynchronously reset flop at its random value until the first clock edge.
  logic                          rst_n = 1'b1;
  logic              [31:0]      random_word;
  logic                          flush;
  logic                          push;
  logic              [ 7:0]      data;
  logic                          pop;
  logic                          mark;
  logic                          ready;
  srr_store_record_t             record;
  logic                          commit_store;
  srr_word_addr_t                commit_word_addr;
  srr_word_t                     commit_data;
  srr_strb_t                     commit_strb;
  srr_mode_e                     ring_mode;
  logic                          ring_clear;
  logic              [ 1:0]      ring_reserve;
  logic                          ring_allocate;
  logic                          ring_coalesce;
  logic                          ring_land;
  logic                          ring_free;
  logic              [ 2:0]      ring_free_count;
  logic                          ring_validate;
  logic                          ring_discard;
  srr_mode_e                     drain_mode;
  srr_slot_t         [ 1:0]      drain_head_start;
  logic              [ 1:0]      drain_validate;
  logic              [ 1:0][2:0] drain_validate_count;
  srr_journal_info_t [ 3:0]      drain_entry;
  logic              [ 1:0]      drain_grant;
  logic              [ 1:0]      drain_hold;
  logic                          drain_stop;
  logic                          drain_aw_ready;
  logic                          drain_w_ready;
  logic                          drain_b_valid;
  logic              [ 1:0]      drain_b_resp;
  logic                          drain_b_keep;
  int unsigned                   drain_beats = 0;
  int unsigned                   drain_errors = 0;
  int unsigned                   drain_wrapped = 0;

  srr_fifo_formal u_fifo (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .flush_i(flush),
      .push_i (push),
      .data_i (data),
      .pop_i  (pop),
      .mark_i (mark)
  );

  srr_skid_formal u_skid (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (push),
      .in_data_i  (data),
      .out_ready_i(ready),
      .mark_i     (mark)
  );

  srr_pending_formal u_pending (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .flush_i           (flush),
      .push_i            (push),
      .push_record_i     (record),
      .commit_store_i    (commit_store),
      .commit_word_addr_i(commit_word_addr),
      .commit_data_i     (commit_data),
      .commit_strb_i     (commit_strb),
      .mark_i            (mark)
  );

  srr_ring_formal u_ring (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .mode_i         (ring_mode),
      .clear_i        (ring_clear),
      .reserve_count_i(ring_reserve),
      .allocate_i     (ring_allocate),
      .coalesce_i     (ring_coalesce),
      .land_i         (ring_land),
      .free_valid_i   (ring_free),
      .free_count_i   (ring_free_count),
      .validate_i     (ring_validate),
      .discard_i      (ring_discard)
  );

  srr_drain_formal u_drain (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .mode_i          (drain_mode),
      .head_start_i    (drain_head_start),
      .validate_i      (drain_validate),
      .validate_count_i(drain_validate_count),
      .entry_i         (drain_entry),
      .grant_i         (drain_grant),
      .hold_i          (drain_hold),
      .drain_stop_i    (drain_stop),
      .aw_ready_i      (drain_aw_ready),
      .w_ready_i       (drain_w_ready),
      .b_valid_i       (drain_b_valid),
      .b_resp_i        (drain_b_resp)
  );

  // Draw ring events that keep to the journal's use of the ring, as the proof assumes
  task automatic draw_ring();
    int unsigned claimed;
    int unsigned size;
    claimed = int'(u_ring.claimed);
    size = int'(u_ring.size);
    ring_mode = srr_mode_e'($urandom % 2);
    ring_clear = claimed == 0 && $urandom % 50 == 0;
    ring_reserve = 2'($urandom % 3);
    if (claimed + int'(ring_reserve) > size) begin
      ring_reserve = 2'(size - claimed);
    end
    ring_allocate = u_ring.unused_q != '0 && $urandom % 2 == 0;
    ring_coalesce = u_ring.unused_q != '0 && !ring_allocate && $urandom % 4 == 0;
    ring_land = u_ring.flight_q != '0 && $urandom % 2 == 0;
    ring_free_count = 3'($urandom % (DrainBurstMax + 1));
    if (int'(ring_free_count) > int'(u_ring.validated_q)) begin
      ring_free_count = 3'(u_ring.validated_q);
    end
    ring_free = $urandom % 3 == 0;
    ring_discard = $urandom % 60 == 0;
    ring_validate = $urandom % 10 == 0 && int'(u_ring.flight_q) == int'(ring_land);
  endtask

  // Draw journal and memory events at the drain as its proof assumes. The mode and the ring start
  // change only in reset, and B stays as it was while the drain holds it off.
  task automatic draw_drain();
    int unsigned room;
    if (!rst_n) begin
      drain_mode = srr_mode_e'($urandom % 2);
      drain_head_start = {SlotWidth'($urandom % 4), SlotWidth'($urandom % 4)};
    end
    for (int ring = 0; ring < 2; ring++) begin
      room = (drain_mode == MODE_SPLIT ? 2 : 4) - int'(u_drain.rings[ring].validated_count);
      drain_validate[ring] = room != 0 && $urandom % 6 == 0 &&
          (ring == 0 || drain_mode == MODE_SPLIT);
      drain_validate_count[ring] = room == 0 ? 3'd1 : 3'(1 + $urandom % room);
    end
    for (int slot = 0; slot < 4; slot++) begin
      drain_entry[slot].word_addr = WordAddrWidth'(10'h3fc + 10'($urandom % 8));
      drain_entry[slot].mask = 4'($urandom);
      drain_entry[slot].device = $urandom % 8 == 0;
      drain_entry[slot].data = $urandom;
    end
    drain_grant = 2'($urandom) | 2'($urandom);
    drain_hold = 2'($urandom) & 2'($urandom) & 2'($urandom);
    drain_stop = $urandom % 16 == 0;
    drain_aw_ready = $urandom % 4 != 0;
    drain_w_ready = $urandom % 4 != 0;
    if (!drain_b_keep) begin
      drain_b_valid = u_drain.writes_done != '0 && $urandom % 2 == 0;
      drain_b_resp  = 2'($urandom % 3 == 0 ? 2'b10 + 2'($urandom % 2) : 2'b00);
    end
  endtask

  // Draw inputs on the falling edge; addresses come from a small set so records repeat
  task automatic draw();
    random_word = $urandom;
    flush = random_word[3:0] == 4'd0;
    push = random_word[4] | random_word[5];
    pop = random_word[6] | random_word[7];
    mark = random_word[9:8] == 2'd0;
    ready = random_word[10] | random_word[11];
    commit_store = random_word[12] & random_word[13];
    data = 8'($urandom);
    record.addr = {28'h8000_000, random_word[15:14], 2'b00};
    record.data = {24'h0, 8'($urandom)};
    record.strb = 4'($urandom);
    commit_word_addr = {28'h2000_000, random_word[17:16]};
    commit_data = {24'h0, 8'($urandom)};
    commit_strb = 4'($urandom);
    draw_ring();
    draw_drain();
  endtask

  // Count the drain cases the random stimulus reaches
  always_ff @(posedge clk) begin
    if (rst_n && u_drain.w_take) begin
      drain_beats <= drain_beats + 1;
      if (32'(u_drain.rings[u_drain.beat_ring].head) + 32'(u_drain.sent_q[u_drain.beat_ring]) >
          32'(u_drain.position_mask[u_drain.beat_ring])) begin
        drain_wrapped <= drain_wrapped + 1;
      end
    end
    if (rst_n && u_drain.b_take && drain_b_resp[1]) begin
      drain_errors <= drain_errors + 1;
    end
  end

  initial begin
    clk = 1'b0;
    rst_n = 1'b0;
    drain_b_keep = 1'b0;
    drain_b_valid = 1'b0;
    draw();
    $display("formal_sim: %0d cycles of random stimulus", Cycles);
    for (int cycle = 0; cycle < Cycles; cycle++) begin
      #5 drain_b_keep = rst_n && drain_b_valid && !u_drain.b_ready;
      clk = 1'b1;
      #5 clk = 1'b0;
      draw();
      rst_n = (cycle > 2) && ($urandom % 5000 != 0);
    end
    $display("formal_sim: drain harness took %0d beats, %0d error responses, %0d wrapped beats",
             drain_beats, drain_errors, drain_wrapped);
    if (drain_beats == 0 || drain_errors == 0 || drain_wrapped == 0) begin
      $display("formal_sim: FAIL, the drain harness did not reach its cases");
    end else begin
      $display("formal_sim: PASS");
    end
    $finish;
  end

endmodule
