// Behavioral journal for the drain testbench

module srr_drain_tb_journal
  import srr_pkg::*;
#(
    parameter int unsigned JournalDepth = srr_pkg::JournalEntries
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  srr_mode_e                                 mode_i,
    input  int unsigned                               grant_percent_i,
    input  logic              [    NumBanks-1:0]      read_valid_i,
    input  srr_slot_t         [    NumBanks-1:0]      read_slot_i,
    output logic              [    NumBanks-1:0]      read_grant_o,
    output logic              [    NumBanks-1:0]      read_data_valid_o,
    output srr_journal_code_t [    NumBanks-1:0]      read_code_o,
    input  logic              [ NumContexts-1:0]      free_valid_i,
    input  logic              [ NumContexts-1:0][2:0] free_count_i,
    input  int unsigned                               completed_i       [NumContexts],
    output srr_tag_t          [JournalDepth-1:0]      tags_o,
    output srr_ring_t         [ NumContexts-1:0]      rings_o,
    output logic                                      double_delivered_o
);

  srr_tag_t                                  tag_q          [JournalDepth];
  srr_word_t                                 data_q         [JournalDepth];
  logic              [JournalCheckWidth-1:0] check_q        [JournalDepth];
  logic                                      uncorrectable_q[JournalDepth];
  logic              [         NumBanks-1:0] pipe_double_q  [           2];
  int unsigned                               head           [ NumContexts];
  int unsigned                               start          [ NumContexts];
  int unsigned                               tail           [ NumContexts];
  int unsigned                               freed          [ NumContexts];
  int unsigned                               reads          [ NumContexts];
  int unsigned                               errors;
  logic              [         NumBanks-1:0] grant_chance_q;
  logic              [         NumBanks-1:0] pipe_valid_q   [           2];
  srr_journal_code_t [         NumBanks-1:0] pipe_code_q    [           2];

  initial begin
    errors = 0;
  end

  function automatic int unsigned ring_size();
    return (mode_i == MODE_LOCKSTEP) ? JournalDepth : JournalDepth / 2;
  endfunction

  function automatic int unsigned slot_of(int unsigned ring, int unsigned count);
    return int'(srr_ring_slot(mode_i, 1'(ring), SlotWidth'(count % ring_size())));
  endfunction

  // Hsiao check bits from the parity-check rows of the code
  function automatic logic [JournalCheckWidth-1:0] encode(srr_journal_info_t info);
    logic [JournalCheckWidth-1:0] check;
    for (int row = 0; row < JournalCheckWidth; row++) begin
      check[row] = ^(info & srr_hsiao_pkg::HsiaoJournalRows[row]);
    end
    return check;
  endfunction

  // Tag check bits from the rows of the tag code
  function automatic logic [TagCheckWidth-1:0] encode_tag(srr_word_addr_t word_addr,
                                                          srr_strb_t mask, logic device);
    logic [TagCheckWidth-1:0] check;
    for (int row = 0; row < TagCheckWidth; row++) begin
      check[row] = ^({word_addr, mask, device} & srr_hsiao_pkg::HsiaoTagRows[row]);
    end
    return check;
  endfunction

  function automatic int unsigned space(int unsigned ring);
    return ring_size() - (tail[ring] - head[ring]);
  endfunction

  function automatic int unsigned open_count(int unsigned ring);
    return tail[ring] - start[ring];
  endfunction

  function automatic int unsigned occupied(int unsigned ring);
    return tail[ring] - head[ring];
  endfunction

  // Append an open entry at the ring's tail. The flip mask models upsets: bits in the address,
  // mask or device field hit the tag flops, the others hit the stored word.
  task automatic push(input int unsigned ring, input srr_word_addr_t word_addr,
                      input srr_strb_t mask, input logic device, input srr_word_t data,
                      input logic [JournalCodeWidth-1:0] flip);
    int unsigned       slot;
    srr_journal_info_t info;
    srr_journal_code_t code;
    if (space(ring) == 0) begin
      $error("journal: push into a full ring %0d", ring);
      errors++;
      return;
    end
    slot = slot_of(ring, tail[ring]);
    info = '{word_addr: word_addr, mask: mask, device: device, data: data};
    code = '{info: info, check: encode(info)};
    code = code ^ flip;
    tag_q[slot] = '{
        written: 1'b1,
        validated: 1'b0,
        device: code.info.device,
        newer_open: 1'b0,
        newer_validated: 1'b0,
        word_addr: code.info.word_addr,
        mask: code.info.mask,
        check: encode_tag(word_addr, mask, device)
    };
    data_q[slot] = code.info.data;
    check_q[slot] = code.check;
    uncorrectable_q[slot] = $countones(flip) > 1;
    tail[ring]++;
  endtask

  // Validate every open entry of the ring
  task automatic validate(input int unsigned ring);
    for (int unsigned count = start[ring]; count != tail[ring]; count++) begin
      tag_q[slot_of(ring, count)].validated = 1'b1;
    end
    start[ring] = tail[ring];
  endtask

  // Restart every ring at position zero, as the journal does at a mode change. The drain
  // handshake makes the change only with the rings empty.
  task automatic restart();
    for (int ring = 0; ring < NumContexts; ring++) begin
      if (tail[ring] != head[ring]) begin
        $error("journal: mode change with %0d entries in ring %0d", tail[ring] - head[ring], ring);
        errors++;
      end
      head[ring]  = 0;
      start[ring] = 0;
      tail[ring]  = 0;
    end
  endtask

  // Live tags and pointers
  always_comb begin
    for (int slot = 0; slot < JournalDepth; slot++) begin
      tags_o[slot] = tag_q[slot];
    end
    for (int ring = 0; ring < NumContexts; ring++) begin
      rings_o[ring].head            = SlotWidth'(head[ring] % ring_size());
      rings_o[ring].start           = SlotWidth'(start[ring] % ring_size());
      rings_o[ring].tail            = SlotWidth'(tail[ring] % ring_size());
      rings_o[ring].count           = OccupancyWidth'(tail[ring] - head[ring]);
      rings_o[ring].validated_count = OccupancyWidth'(start[ring] - head[ring]);
    end
  end

  assign read_grant_o       = read_valid_i & grant_chance_q;
  assign read_data_valid_o  = pipe_valid_q[1];
  assign read_code_o        = pipe_code_q[1];
  assign double_delivered_o = |(pipe_valid_q[1] & pipe_double_q[1]);

  // Reads, frees and reset
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int slot = 0; slot < JournalDepth; slot++) begin
        tag_q[slot] = '0;
        data_q[slot] = '0;
        check_q[slot] = '0;
        uncorrectable_q[slot] = 1'b0;
      end
      for (int ring = 0; ring < NumContexts; ring++) begin
        head[ring]  = 0;
        start[ring] = 0;
        tail[ring]  = 0;
        freed[ring] = 0;
        reads[ring] = 0;
      end
      grant_chance_q   <= '0;
      pipe_valid_q[0]  <= '0;
      pipe_valid_q[1]  <= '0;
      pipe_code_q[0]   <= '0;
      pipe_code_q[1]   <= '0;
      pipe_double_q[0] <= '0;
      pipe_double_q[1] <= '0;
    end else begin
      // Serve granted reads with the tag fields of this cycle
      for (int bank = 0; bank < NumBanks; bank++) begin
        pipe_valid_q[0][bank] <= read_grant_o[bank];
        if (read_grant_o[bank]) begin
          int unsigned slot;
          int unsigned ring;
          int unsigned position;
          srr_journal_code_t code;
          slot = int'(read_slot_i[bank]);
          if (slot % 2 != bank || slot >= JournalDepth) begin
            $error("journal: bank %0d read of slot %0d", bank, slot);
            errors++;
          end
          ring = (mode_i == MODE_LOCKSTEP) ? 0 : slot % 2;
          position = (mode_i == MODE_LOCKSTEP) ? slot : slot / 2;
          if (((position + ring_size() - (head[ring] % ring_size())) % ring_size()) >=
              start[ring] - head[ring] || !tag_q[slot].validated || !tag_q[slot].written) begin
            $error("journal: drain read of slot %0d that is not validated", slot);
            errors++;
          end
          code.info = '{
              word_addr: tag_q[slot].word_addr,
              mask: tag_q[slot].mask,
              device: tag_q[slot].device,
              data: data_q[slot]
          };
          code.check = check_q[slot];
          pipe_code_q[0][bank]   <= code;
          pipe_double_q[0][bank] <= uncorrectable_q[slot];
          reads[ring]++;
        end
      end
      pipe_valid_q[1]  <= pipe_valid_q[0];
      pipe_code_q[1]   <= pipe_code_q[0];
      pipe_double_q[1] <= pipe_double_q[0];

      // Free at the head, only what memory has answered
      for (int ring = 0; ring < NumContexts; ring++) begin
        if (free_valid_i[ring]) begin
          int unsigned count;
          count = int'(free_count_i[ring]);
          if (count == 0 || count > start[ring] - head[ring]) begin
            $error("journal: free of %0d entries with %0d validated in ring %0d", count,
                   start[ring] - head[ring], ring);
            errors++;
          end
          if (freed[ring] + count > completed_i[ring]) begin
            $error("journal: ring %0d frees %0d entries, memory has completed %0d", ring,
                   freed[ring] + count, completed_i[ring]);
            errors++;
          end
          for (int entry = 0; entry < int'(count); entry++) begin
            tag_q[slot_of(ring, head[ring])].written   = 1'b0;
            tag_q[slot_of(ring, head[ring])].validated = 1'b0;
            head[ring]++;
          end
          freed[ring] += count;
        end
      end

      for (int bank = 0; bank < NumBanks; bank++) begin
        grant_chance_q[bank] <= ($urandom_range(99) < grant_percent_i);
      end
    end
  end

endmodule
