// Formal harnesses on random stimulus

module srr_formal_sim;
  import srr_pkg::*;

  localparam int unsigned Cycles = 200000;

  logic                     clk;
  logic                     rst_n;
  logic              [31:0] random_word;
  logic                     flush;
  logic                     push;
  logic              [ 7:0] data;
  logic                     pop;
  logic                     mark;
  logic                     ready;
  srr_store_record_t        record;
  logic                     commit_store;
  srr_word_addr_t           commit_word_addr;
  srr_word_t                commit_data;
  srr_strb_t                commit_strb;
  srr_mode_e                ring_mode;
  logic                     ring_clear;
  logic              [ 1:0] ring_reserve;
  logic                     ring_allocate;
  logic                     ring_coalesce;
  logic                     ring_land;
  logic                     ring_free;
  logic              [ 2:0] ring_free_count;
  logic                     ring_validate;
  logic                     ring_discard;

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
  endtask

  initial begin
    clk   = 1'b0;
    rst_n = 1'b0;
    draw();
    $display("formal_sim: %0d cycles of random stimulus", Cycles);
    for (int cycle = 0; cycle < Cycles; cycle++) begin
      #5 clk = 1'b1;
      #5 clk = 1'b0;
      draw();
      rst_n = (cycle > 2) && ($urandom % 5000 != 0);
    end
    $display("formal_sim: PASS");
    $finish;
  end

endmodule
