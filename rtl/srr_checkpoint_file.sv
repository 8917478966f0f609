// Register checkpoint file of one core

module srr_checkpoint_file
  import srr_pkg::*;
(
    input  logic                                                        clk_i,
    input  logic                                                        rst_ni,
    input  srr_commit_t                                                 commit_i,
    input  logic                                                        vp_i,
    input  logic                                                        discard_i,
    input  logic                                                        boot_i,
    input  srr_addr_t                                                   boot_pc_i,
    input  logic        [                1:0]                           writeback_valid_i,
    input  logic        [                1:0][$clog2(RestoreBeats)-1:0] writeback_pair_i,
    input  logic        [                1:0]                           writeback_slot_i,
    input  logic        [                1:0][ CheckpointCodeWidth-1:0] writeback_code_i,
    input  logic        [                1:0][$clog2(RestoreBeats)-1:0] read_pair_i,
    input  logic        [                1:0]                           read_slot_i,
    output logic        [                1:0][ CheckpointCodeWidth-1:0] read_code_o,
    output logic        [CheckpointWords-1:0]                           select_o,
    output logic        [CheckpointWords-1:0]                           dirty_o,
    output logic        [CheckpointWords-1:0][                     1:0] slot_write_o,
    output logic                                                        initialized_o
);

  localparam int unsigned CodeWidth = CheckpointCodeWidth;
  localparam int unsigned CheckWidth = CheckpointCheckWidth;

  typedef logic [CodeWidth-1:0] code_t;

  logic  [CheckpointWords-1:0]      select_q;
  logic  [CheckpointWords-1:0]      dirty_q;
  logic                             initialized_q;
  logic  [CheckpointWords-1:0]      commit_write;
  logic  [CheckpointWords-1:0]      writeback_hit;
  logic  [                1:0]      commit_bus;
  code_t [                1:0]      word_bus;
  logic  [CheckpointWords-1:0][1:0] slot_write;
  code_t [CheckpointWords-1:0][1:0] slot_data;
  code_t [CheckpointWords-1:0][1:0] slot_value;
  logic  [CheckpointWords-1:0][1:0] slot_clock;

  logic  [     CheckWidth-1:0]      rd_check;
  logic  [     CheckWidth-1:0]      next_pc_check;
  logic  [     CheckWidth-1:0]      boot_pc_check;
  code_t                            rd_code;
  code_t                            next_pc_code;
  code_t                            boot_pc_code;

  // Encode the commit and boot values
  srr_hsiao_enc #(
      .InfoWidth (DataWidth),
      .CheckWidth(CheckWidth)
  ) u_rd_enc (
      .info_i (commit_i.rd_value),
      .check_o(rd_check)
  );

  srr_hsiao_enc #(
      .InfoWidth (DataWidth),
      .CheckWidth(CheckWidth)
  ) u_next_pc_enc (
      .info_i (commit_i.next_pc),
      .check_o(next_pc_check)
  );

  srr_hsiao_enc #(
      .InfoWidth (DataWidth),
      .CheckWidth(CheckWidth)
  ) u_boot_pc_enc (
      .info_i (boot_pc_i),
      .check_o(boot_pc_check)
  );

  assign rd_code      = {rd_check, commit_i.rd_value};
  assign next_pc_code = {next_pc_check, commit_i.next_pc};
  assign boot_pc_code = {boot_pc_check, boot_pc_i};

  // Decode the word written by the commit; every commit writes the PC word
  always_comb begin
    commit_write[0] = commit_i.valid;
    for (int word = 1; word < CheckpointWords; word++) begin
      commit_write[word] = commit_i.valid && (commit_i.rd == RegIndexWidth'(word));
    end
  end

  // Decode the write-back ports; port p serves the words of parity p
  always_comb begin
    for (int word = 0; word < CheckpointWords; word++) begin
      writeback_hit[word] = writeback_valid_i[word%2] &&
          (writeback_pair_i[word%2] == ($clog2(RestoreBeats))'(word / 2));
    end
  end

  // Drive one data bus per word parity
  //
  // Words 1 to 31 take their data from the bus of their parity, so a write-back yields to a
  // commit or boot on that bus and the scrubber retries it on its next pass. The PC word is
  // written on every commit and has a bus per slot, so that its write-backs still land.
  always_comb begin
    for (int parity = 0; parity < 2; parity++) begin
      commit_bus[parity] = commit_i.valid && (commit_i.rd != '0) && (commit_i.rd[0] == 1'(parity));
      word_bus[parity]   = boot_i ? '0 : commit_bus[parity] ? rd_code : writeback_code_i[parity];
    end
  end

  // Select slot enables; a commit goes to the log slot and boot to the checkpoint slot
  for (genvar word = 0; word < CheckpointWords; word++) begin : g_word
    for (genvar slot = 0; slot < 2; slot++) begin : g_slot
      logic commit_slot;
      logic boot_slot;
      logic writeback_slot;

      assign commit_slot = commit_write[word] && (select_q[word] != 1'(slot));
      assign boot_slot   = boot_i && (select_q[word] == 1'(slot));

      if (word == 0) begin : g_pc
        assign writeback_slot = writeback_hit[word] && (writeback_slot_i[0] == 1'(slot))
            && !boot_i && !commit_slot;
        assign slot_data[word][slot] = boot_i ? boot_pc_code
            : commit_slot ? next_pc_code : writeback_code_i[0];
      end else begin : g_register
        assign writeback_slot = writeback_hit[word] && (writeback_slot_i[word%2] == 1'(slot))
            && !boot_i && !commit_bus[word%2];
        assign slot_data[word][slot] = word_bus[word%2];
      end

      assign slot_write[word][slot] = commit_slot || boot_slot || writeback_slot;

      srr_clock_gate u_clock_gate (
          .clk_i        (clk_i),
          .enable_i     (slot_write[word][slot]),
          .test_enable_i(1'b0),
          .clk_o        (slot_clock[word][slot])
      );

      code_t slot_q;

      always_ff @(posedge slot_clock[word][slot]) begin
        slot_q <= slot_data[word][slot];
      end

      assign slot_value[word][slot] = slot_q;
    end
  end

  // Flip the select bit of every dirty or written word at a VP; clearing dirty wins
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_q <= '0;
    end else if (vp_i) begin
      select_q <= select_q ^ (dirty_q | commit_write);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dirty_q <= '0;
    end else if (vp_i || discard_i || boot_i) begin
      dirty_q <= '0;
    end else if (commit_i.valid) begin
      dirty_q <= dirty_q | commit_write;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      initialized_q <= 1'b0;
    end else if (boot_i) begin
      initialized_q <= 1'b1;
    end
  end

  // Read one even and one odd word
  for (genvar port = 0; port < 2; port++) begin : g_read
    assign read_code_o[port] = slot_value[{read_pair_i[port], 1'(port)}][read_slot_i[port]];
  end

  // Only the value, PC fields and rd index of the commit are used
  logic unused_commit;
  assign unused_commit = ^{commit_i.pc, commit_i.insn, commit_i.store_valid, commit_i.store_addr,
                           commit_i.store_data, commit_i.store_strb, commit_i.trap};

  assign select_o = select_q;
  assign dirty_o = dirty_q;
  assign slot_write_o = slot_write;
  assign initialized_o = initialized_q;

endmodule
