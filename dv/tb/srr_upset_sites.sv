// Upset sites inside the block

// Every hierarchical path into the design that an injection uses is kept in this module.
module srr_upset_sites
  import srr_pkg::*;
();

  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned Rows = JournalEntries / NumBanks;
  localparam int unsigned TagBits = TagInfoWidth + TagCheckWidth;
  localparam int unsigned SlotsPerWord = 2;

  // Journal tags and state, read whole
  logic [JournalEntries-1:0] tag_written;
  logic [JournalEntries-1:0] tag_validated;
  srr_word_addr_t [JournalEntries-1:0] tag_word_addr;

  assign tag_written   = srr_tb_top.u_dut.u_journal.u_tags.written_q;
  assign tag_validated = srr_tb_top.u_dut.u_journal.u_tags.validated_q;
  assign tag_word_addr = srr_tb_top.u_dut.u_journal.u_tags.word_addr_q;

  // Checkpoint slot selects and dirty bits per file
  logic [NumCores-1:0][CheckpointWords-1:0] checkpoint_select;
  logic [NumCores-1:0][CheckpointWords-1:0] checkpoint_dirty;

  assign checkpoint_select[0] = srr_tb_top.u_dut.u_checkpoint.g_file[0].u_file.select_q;
  assign checkpoint_select[1] = srr_tb_top.u_dut.u_checkpoint.g_file[1].u_file.select_q;
  assign checkpoint_dirty[0]  = srr_tb_top.u_dut.u_checkpoint.g_file[0].u_file.dirty_q;
  assign checkpoint_dirty[1]  = srr_tb_top.u_dut.u_checkpoint.g_file[1].u_file.dirty_q;

  logic [CheckpointCodeWidth-1:0] checkpoint_code[NumCores][CheckpointWords][SlotsPerWord];

  // Requests; the generated blocks below wake on a new request and apply it at once, so a
  // test calls the flip tasks at a falling edge
  int unsigned ram_requests;
  int unsigned ram_slot;
  logic [JournalRamWidth-1:0] ram_mask;
  int unsigned tag_requests;
  int unsigned tag_slot;
  logic [TagBits-1:0] tag_mask;
  int unsigned checkpoint_requests;
  int unsigned checkpoint_file;
  int unsigned checkpoint_word;
  int unsigned checkpoint_slot;
  logic [CheckpointCodeWidth-1:0] checkpoint_mask;

  int unsigned stuck_requests;
  int unsigned stuck_slot;
  logic stuck_value;
  bit stuck_armed;

  // Accesses to the watched SRAM row after a flip; the first one decides whether it is read
  int unsigned watch_slot;
  bit watch_armed;
  bit watch_read;
  bit watch_rewritten;

  initial begin
    ram_requests = 0;
    tag_requests = 0;
    checkpoint_requests = 0;
    stuck_requests = 0;
    stuck_armed = 1'b0;
    watch_armed = 1'b0;
    watch_read = 1'b0;
    watch_rewritten = 1'b0;
  end

  // Journal SRAM words: entry s sits in bank s mod 2, row s / 2
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_ram
    always @(ram_requests) begin
      if (ram_slot % NumBanks == bank) begin
        srr_tb_top.u_dut.u_journal.g_bank[bank].u_bank.u_ram.memory[ram_slot/NumBanks] =
            srr_tb_top.u_dut.u_journal.g_bank[bank].u_bank.u_ram.memory[ram_slot/NumBanks] ^
            ram_mask;
      end
    end
  end

  // Sample each bank's port at the edge where the wrapper takes the access
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_watch
    always @(posedge srr_tb_top.clk) begin
      if (watch_armed && watch_slot % NumBanks == bank &&
          srr_tb_top.u_dut.u_journal.g_bank[bank].u_bank.u_ram.req_i &&
          32'(srr_tb_top.u_dut.u_journal.g_bank[bank].u_bank.u_ram.addr_i) ==
          watch_slot / NumBanks) begin
        if (srr_tb_top.u_dut.u_journal.g_bank[bank].u_bank.u_ram.write_i) begin
          watch_rewritten = 1'b1;
        end else begin
          watch_read = 1'b1;
        end
        watch_armed = 1'b0;
      end
    end
  end

  // Journal tag fields: word address, mask, device flag and the check bits, from bit 0 up. The
  // flops belong to the block's own processes, so a flip is a force released a moment later,
  // which leaves the flipped value in the flop until its next write.
  for (genvar slot = 0; slot < JournalEntries; slot++) begin : g_tag
    srr_word_addr_t word_addr;
    srr_strb_t mask;
    logic device;
    logic [TagCheckWidth-1:0] check;
    always @(tag_requests) begin
      if (tag_slot == slot) begin
        word_addr = srr_tb_top.u_dut.u_journal.u_tags.g_fields[slot].word_addr_field_q ^
              tag_mask[WordAddrWidth-1:0];
        mask = srr_tb_top.u_dut.u_journal.u_tags.g_fields[slot].mask_field_q ^
              tag_mask[WordAddrWidth+:StrbWidth];
        device = srr_tb_top.u_dut.u_journal.u_tags.g_fields[slot].device_field_q ^
              tag_mask[WordAddrWidth+StrbWidth];
        check = srr_tb_top.u_dut.u_journal.u_tags.g_fields[slot].check_field_q ^
              tag_mask[TagInfoWidth+:TagCheckWidth];
        force srr_tb_top.u_dut.u_journal.u_tags.g_fields[slot].word_addr_field_q = word_addr;
        force srr_tb_top.u_dut.u_journal.u_tags.g_fields[slot].mask_field_q = mask;
        force srr_tb_top.u_dut.u_journal.u_tags.g_fields[slot].device_field_q = device;
        force srr_tb_top.u_dut.u_journal.u_tags.g_fields[slot].check_field_q = check;
        #1ns;
        release srr_tb_top.u_dut.u_journal.u_tags.g_fields[slot].word_addr_field_q;
        release srr_tb_top.u_dut.u_journal.u_tags.g_fields[slot].mask_field_q;
        release srr_tb_top.u_dut.u_journal.u_tags.g_fields[slot].device_field_q;
        release srr_tb_top.u_dut.u_journal.u_tags.g_fields[slot].check_field_q;
      end
    end
  end

  // Tag check output of one entry held at a value, for the tag checker self-test. Every other
  // entry's output is released, so one request moves the stuck output or ends it.
  for (genvar slot = 0; slot < JournalEntries; slot++) begin : g_stuck
    always @(stuck_requests) begin
      if (stuck_armed && stuck_slot == slot) begin
        force srr_tb_top.u_dut.u_journal.u_tags.g_check[slot].entry_error = stuck_value;
      end else begin
        release srr_tb_top.u_dut.u_journal.u_tags.g_check[slot].entry_error;
      end
    end
  end

  // Checkpoint slots
  for (genvar file = 0; file < NumCores; file++) begin : g_file
    for (genvar word = 0; word < CheckpointWords; word++) begin : g_word
      for (genvar slot = 0; slot < SlotsPerWord; slot++) begin : g_slot
        logic [CheckpointCodeWidth-1:0] value;
        assign checkpoint_code[file][word][slot] =
            srr_tb_top.u_dut.u_checkpoint.g_file[file].u_file.g_word[word].g_slot[slot].slot_q;
        always @(checkpoint_requests) begin
          if (checkpoint_file == file && checkpoint_word == word && checkpoint_slot == slot) begin
            value = srr_tb_top.u_dut.u_checkpoint.g_file[file].u_file.g_word[word].g_slot[slot]
                  .slot_q ^ checkpoint_mask;
            force srr_tb_top.u_dut.u_checkpoint.g_file[file].u_file.g_word[word].g_slot[slot]
                  .slot_q = value;
            #1ns;
            release srr_tb_top.u_dut.u_checkpoint.g_file[file].u_file.g_word[word].g_slot[slot]
                  .slot_q;
          end
        end
      end
    end
  end

  // Flip bits of the SRAM word of a journal entry (data 39:8, check bits 7:0)
  task automatic flip_journal_word(input int unsigned slot, input logic [JournalRamWidth-1:0] mask);
    ram_slot = slot;
    ram_mask = mask;
    ram_requests++;
  endtask

  // Watch the SRAM row of an entry from the next edge on
  task automatic watch_journal_word(input int unsigned slot);
    watch_slot = slot;
    watch_read = 1'b0;
    watch_rewritten = 1'b0;
    watch_armed = 1'b1;
  endtask

  task automatic unwatch_journal_word();
    watch_armed = 1'b0;
  endtask

  // The first access to the watched row since the flip was a read
  function automatic bit journal_word_read();
    return watch_read;
  endfunction

  // The first access to the watched row since the flip was a write
  function automatic bit journal_word_rewritten();
    return watch_rewritten;
  endfunction

  task automatic flip_journal_tag(input int unsigned slot, input logic [TagBits-1:0] mask);
    tag_slot = slot;
    tag_mask = mask;
    tag_requests++;
  endtask

  // Flip one bit of the word address in a tag
  task automatic flip_tag_address(input int unsigned slot, input int unsigned bit_index);
    flip_journal_tag(slot, TagBits'(1) << bit_index);
  endtask

  task automatic flip_checkpoint(input int unsigned file, input int unsigned word,
                                 input int unsigned slot,
                                 input logic [CheckpointCodeWidth-1:0] mask);
    checkpoint_file = file;
    checkpoint_word = word;
    checkpoint_slot = slot;
    checkpoint_mask = mask;
    checkpoint_requests++;
  endtask

  // Hold the tag check output of one entry at a value, only while CTRL.SELFTEST is 1
  task automatic stick_tag_check(input int unsigned slot, input logic value);
    stuck_slot  = slot;
    stuck_value = value;
    stuck_armed = 1'b1;
    stuck_requests++;
  endtask

  task automatic release_tag_check();
    stuck_armed = 1'b0;
    stuck_requests++;
  endtask

  function automatic logic [JournalRamWidth-1:0] journal_word(input int unsigned slot);
    if (slot % NumBanks == 0) begin
      return srr_tb_top.u_dut.u_journal.g_bank[0].u_bank.u_ram.memory[slot/NumBanks];
    end
    return srr_tb_top.u_dut.u_journal.g_bank[1].u_bank.u_ram.memory[slot/NumBanks];
  endfunction

  function automatic logic entry_occupied(input int unsigned slot);
    return tag_written[slot];
  endfunction

  function automatic logic entry_validated(input int unsigned slot);
    return tag_validated[slot];
  endfunction

  function automatic logic [AddrWidth-1:0] entry_address(input int unsigned slot);
    return {tag_word_addr[slot], 2'b00};
  endfunction

  // Store landing in the journal at the end of this cycle, and whether it allocated its entry
  function automatic bit store_landing(output int ring, output logic [AddrWidth-1:0] address,
                                       output bit allocate, output int unsigned slot);
    ring = int'(srr_tb_top.u_dut.u_journal.write_q.ring);
    address = {srr_tb_top.u_dut.u_journal.write_q.info.word_addr, 2'b00};
    allocate = srr_tb_top.u_dut.u_journal.write_q.allocate;
    slot = 32'(srr_tb_top.u_dut.u_journal.write_q.slot);
    return srr_tb_top.u_dut.u_journal.write_land && !srr_tb_top.u_dut.u_journal.write_q.info.device;
  endfunction

  // The checkpoint slot of a word, and its log slot while the word is dirty
  function automatic int unsigned checkpoint_slot_of(input int unsigned file,
                                                     input int unsigned word);
    return 32'(checkpoint_select[file][word]);
  endfunction

  function automatic logic [CheckpointCodeWidth-1:0] checkpoint_value(
      input int unsigned file, input int unsigned word, input int unsigned slot);
    return checkpoint_code[file][word][slot];
  endfunction

  function automatic logic checkpoint_dirty_word(input int unsigned file, input int unsigned word);
    return checkpoint_dirty[file][word];
  endfunction

endmodule
