// Core data-port master model

module srr_coreside_master
  import srr_pkg::*;
#(
    parameter string Name = "core"
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                run_i,
    input  logic                restart_i,
    input  logic         [31:0] seed_i,
    input  logic                squash_i,
    input  logic                hold_ready_i,
    input  logic                hold_b_ready_i,
    input  logic                hold_r_ready_i,
    input  logic         [ 2:0] store_size_i,
    output srr_axi_req_t        axi_req_o,
    input  srr_axi_rsp_t        axi_rsp_i,
    output srr_commit_t         commit_o,
    output logic                idle_o,
    output int unsigned         errors_o,
    output int unsigned         writes_done_o,
    output int unsigned         reads_done_o,
    output int unsigned         stores_committed_o
);

  localparam int unsigned QueueBits = 4;
  localparam int unsigned MaxWrites = 6;
  localparam int unsigned MaxReads = 5;
  localparam int unsigned MaxStoresWaiting = 3;
  localparam logic [31:0] DeviceBase = 32'h4000_0000;
  localparam logic [31:0] SecondDeviceBase = 32'h4001_0000;

  typedef struct packed {
    logic [AxiIdWidth-1:0] id;
    logic [1:0]            resp;
    logic                  tolerant;
  } expected_write_t;

  typedef struct packed {
    logic [AxiIdWidth-1:0] id;
    logic [7:0]            len;
    srr_word_addr_t        word_addr;
    logic                  tolerant;
  } expected_read_t;

  // Memory contents and responses as the forwarding model returns them
  function automatic srr_word_t memory_word(srr_word_addr_t word_addr);
    return 32'(word_addr) * 32'h9E37_79B1 ^ 32'h5A5A_0F0F;
  endfunction

  function automatic logic [1:0] memory_resp(srr_word_addr_t word_addr);
    return (word_addr[5:0] == 6'h2A) ? AxiRespSlverr : AxiRespOkay;
  endfunction

  // Transfers that a core port answers SLVERR with no side effect
  function automatic logic unsupported(srr_axi_ax_t ax);
    return ax.len != '0 || ax.size > 3'd2;
  endfunction

  function automatic logic [31:0] xorshift(logic [31:0] value);
    logic [31:0] x;
    x = value;
    x = x ^ (x << 13);
    x = x ^ (x >> 17);
    x = x ^ (x << 5);
    return x;
  endfunction

  function automatic srr_addr_t pick_address(logic [31:0] random, logic [1:0] size);
    srr_addr_t base;
    srr_addr_t addr;
    case (random[1:0])
      2'd0:    base = DeviceBase;
      2'd1:    base = SecondDeviceBase + 32'(random[2]) * 32'h1000;
      default: base = 32'h0000_1000 * 32'(random[4:3]);
    endcase

    // Now and then use a page just outside a device region
    if (random[31:29] == 3'd0) begin
      case (random[28:27])
        2'd0:    base = DeviceBase - 32'h1000;
        2'd1:    base = DeviceBase + 32'h1000;
        2'd2:    base = SecondDeviceBase - 32'h1000;
        default: base = SecondDeviceBase + 32'h2000;
      endcase
    end
    addr = base + {24'd0, random[10:5], 2'b00};
    case (size)
      2'd0:    addr[1:0] = random[12:11];
      2'd1:    addr[1:0] = {random[12], 1'b0};
      default: addr[1:0] = 2'b00;
    endcase
    return addr;
  endfunction

  function automatic srr_strb_t size_strobes(logic [1:0] offset, logic [1:0] size);
    case (size)
      2'd0:    return srr_strb_t'(4'b0001 << offset);
      2'd1:    return offset[1] ? 4'b1100 : 4'b0011;
      default: return 4'b1111;
    endcase
  endfunction

  logic              [         31:0] state_q;
  logic              [         31:0] r0;
  logic              [         31:0] r1;
  logic              [         31:0] r2;
  logic              [         31:0] r3;
  logic              [         31:0] r4;

  srr_axi_req_t                      req_q;
  logic              [          7:0] write_beats_left_q;

  expected_write_t                   write_queue              [2**QueueBits];
  logic              [QueueBits-1:0] write_head_q;
  logic              [QueueBits-1:0] write_tail_q;
  int unsigned                       writes_owed_q;
  expected_read_t                    read_queue               [2**QueueBits];
  logic              [QueueBits-1:0] read_head_q;
  logic              [QueueBits-1:0] read_tail_q;
  int unsigned                       reads_owed_q;
  logic              [          7:0] read_beat_q;

  srr_store_record_t                 store_queue              [2**QueueBits];
  logic              [QueueBits-1:0] store_head_q;
  logic              [QueueBits-1:0] store_tail_q;
  int unsigned                       stores_waiting_q;

  srr_commit_t                       commit_q;
  logic                              bypass_q;
  logic              [         31:0] pc_q;

  logic                              write_handshake;
  logic                              store_handshake;
  logic                              read_handshake;
  logic                              write_response_handshake;
  logic                              read_data_handshake;
  logic                              bypass_commit;
  logic                              response_held;

  int unsigned                       errors_q;
  int unsigned                       writes_done_q;
  int unsigned                       reads_done_q;
  int unsigned                       stores_committed_q;

  assign r0 = xorshift(state_q);
  assign r1 = xorshift(r0);
  assign r2 = xorshift(r1);
  assign r3 = xorshift(r2);
  assign r4 = xorshift(r3);

  assign axi_req_o = req_q;
  assign write_handshake = req_q.aw_valid && axi_rsp_i.aw_ready;
  assign store_handshake = write_handshake && !unsupported(req_q.aw) && !squash_i;
  assign read_handshake = req_q.ar_valid && axi_rsp_i.ar_ready;
  assign write_response_handshake = axi_rsp_i.b_valid && req_q.b_ready;
  assign read_data_handshake = axi_rsp_i.r_valid && req_q.r_ready;

  // Commit a store in the cycle of its handshake now and then, when nothing else is queued
  assign bypass_commit = !commit_q.valid && bypass_q && store_handshake &&
      stores_waiting_q == 0 && run_i;

  always_comb begin
    commit_o = commit_q;
    if (bypass_commit) begin
      commit_o             = '0;
      commit_o.valid       = 1'b1;
      commit_o.pc          = pc_q;
      commit_o.next_pc     = pc_q + 4;
      commit_o.insn        = 32'h0000_2023;
      commit_o.store_valid = 1'b1;
      commit_o.store_addr  = req_q.aw.addr;
      commit_o.store_data  = req_q.w.data;
      commit_o.store_strb  = req_q.w.strb;
    end
  end

  // A core may hold a shown B or last R beat across a restart when that transfer is all it has
  // outstanding
  assign response_held = !req_q.aw_valid && !req_q.w_valid && !req_q.ar_valid &&
      ((writes_owed_q == 1 && reads_owed_q == 0 && axi_rsp_i.b_valid && !req_q.b_ready) ||
       (writes_owed_q == 0 && reads_owed_q == 1 && axi_rsp_i.r_valid && axi_rsp_i.r.last &&
        !req_q.r_ready));

  assign idle_o = !req_q.aw_valid && !req_q.w_valid && !req_q.ar_valid && writes_owed_q == 0 &&
      reads_owed_q == 0;
  assign errors_o = errors_q;
  assign writes_done_o = writes_done_q;
  assign reads_done_o = reads_done_q;
  assign stores_committed_o = stores_committed_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q            <= seed_i | 32'd1;
      req_q              <= '0;
      req_q.b_ready      <= 1'b1;
      req_q.r_ready      <= 1'b1;
      write_beats_left_q <= '0;
      write_head_q       <= '0;
      write_tail_q       <= '0;
      writes_owed_q      <= 0;
      read_head_q        <= '0;
      read_tail_q        <= '0;
      reads_owed_q       <= 0;
      read_beat_q        <= '0;
      store_head_q       <= '0;
      store_tail_q       <= '0;
      stores_waiting_q   <= 0;
      commit_q           <= '0;
      bypass_q           <= 1'b0;
      pc_q               <= 32'h0000_0100;
    end else if (restart_i) begin
      state_q          <= seed_i | 32'd1;
      store_head_q     <= '0;
      store_tail_q     <= '0;
      stores_waiting_q <= 0;
      commit_q         <= '0;
      bypass_q         <= 1'b0;
      pc_q             <= 32'h0000_0100;
      if (!idle_o && !response_held) begin
        $display("%s: ERROR restart while transactions are outstanding", Name);
        errors_q <= errors_q + 1;
      end
    end else begin
      automatic srr_axi_req_t next_req = req_q;
      automatic int unsigned writes_owed = writes_owed_q;
      automatic int unsigned reads_owed = reads_owed_q;
      automatic int unsigned stores_waiting = stores_waiting_q;
      automatic logic [QueueBits-1:0] store_head = store_head_q;
      automatic logic [QueueBits-1:0] store_tail = store_tail_q;

      state_q <= r4;

      // Check write responses in order
      if (write_response_handshake) begin
        if (writes_owed == 0) begin
          $display("%s: ERROR B with no write outstanding at %0t", Name, $time);
          errors_q <= errors_q + 1;
        end else begin
          if (axi_rsp_i.b.id != write_queue[write_head_q].id ||
              (axi_rsp_i.b.resp != write_queue[write_head_q].resp &&
               !(write_queue[write_head_q].tolerant || squash_i))) begin
            $display("%s: ERROR B id %0h resp %0d, expected id %0h resp %0d", Name, axi_rsp_i.b.id,
                     axi_rsp_i.b.resp, write_queue[write_head_q].id,
                     write_queue[write_head_q].resp);
            errors_q <= errors_q + 1;
          end
          write_head_q <= write_head_q + 1'b1;
          writes_owed--;
          writes_done_q <= writes_done_q + 1;
        end
      end

      // Check read beats in order
      if (read_data_handshake) begin
        if (reads_owed == 0) begin
          $display("%s: ERROR R with no read outstanding at %0t", Name, $time);
          errors_q <= errors_q + 1;
        end else begin
          automatic expected_read_t expected = read_queue[read_head_q];
          automatic logic last = (read_beat_q == expected.len);
          automatic logic data_ok;
          // A squash may answer any read outstanding across it with zero data
          if ((expected.tolerant || squash_i) && axi_rsp_i.r.resp == AxiRespOkay &&
              axi_rsp_i.r.data == '0) begin
            data_ok = 1'b1;
          end else if (expected.len != '0) begin
            data_ok = axi_rsp_i.r.resp == AxiRespSlverr;
          end else begin
            data_ok = axi_rsp_i.r.data == memory_word(expected.word_addr) &&
                axi_rsp_i.r.resp == memory_resp(expected.word_addr);
          end
          if (axi_rsp_i.r.id != expected.id || axi_rsp_i.r.last != last || !data_ok) begin
            $display("%s: ERROR R id %0h data %08h resp %0d last %0d for word %08h len %0d", Name,
                     axi_rsp_i.r.id, axi_rsp_i.r.data, axi_rsp_i.r.resp, axi_rsp_i.r.last, {
                     expected.word_addr, 2'b00}, expected.len);
            errors_q <= errors_q + 1;
          end
          if (last) begin
            read_head_q <= read_head_q + 1'b1;
            read_beat_q <= '0;
            reads_owed--;
            reads_done_q <= reads_done_q + 1;
          end else begin
            read_beat_q <= read_beat_q + 1'b1;
          end
        end
      end

      // Reads outstanding at a squash may be answered with zero data
      if (squash_i) begin
        for (int entry = 0; entry < 2 ** QueueBits; entry++) begin
          read_queue[entry].tolerant  <= 1'b1;
          write_queue[entry].tolerant <= 1'b1;
        end
      end

      // Write address and data, then any further burst beats
      if (write_handshake) begin
        write_queue[write_tail_q] <= '{
            id: req_q.aw.id,
            resp: unsupported(req_q.aw) ? AxiRespSlverr : AxiRespOkay,
            tolerant: squash_i
        };
        write_tail_q <= write_tail_q + 1'b1;
        writes_owed++;
        next_req.aw_valid = 1'b0;
        if (req_q.aw.len == '0) begin
          next_req.w_valid = 1'b0;
          if (store_handshake && !bypass_commit) begin
            store_queue[store_tail] <= '{
                addr: req_q.aw.addr,
                data: req_q.w.data,
                strb: req_q.w.strb
            };
            store_tail = store_tail + 1'b1;
            stores_waiting++;
          end
        end else begin
          write_beats_left_q <= req_q.aw.len;
          next_req.w.data = r3;
          next_req.w.last = (req_q.aw.len == 8'd1);
        end
      end else if (!req_q.aw_valid && req_q.w_valid && axi_rsp_i.w_ready) begin
        if (write_beats_left_q == 8'd1) begin
          next_req.w_valid = 1'b0;
        end else begin
          next_req.w.data = r3;
          next_req.w.last = (write_beats_left_q == 8'd2);
        end
        write_beats_left_q <= write_beats_left_q - 1'b1;
      end

      // A core has only a few stores between acceptance and commit
      if (!next_req.aw_valid && !next_req.w_valid && run_i && r0[1:0] != 2'd0 &&
          writes_owed < MaxWrites && stores_waiting < MaxStoresWaiting) begin
        automatic logic [1:0] size = r1[14:13];
        automatic srr_addr_t addr = pick_address(r1, size);
        next_req.aw_valid = 1'b1;
        next_req.w_valid  = 1'b1;
        next_req.aw       = '0;
        next_req.aw.id    = r1[18:15];
        next_req.aw.addr  = addr;
        next_req.aw.size  = (size == 2'd3) ? 3'd2 : 3'(size);
        next_req.aw.burst = AxiBurstIncr;
        next_req.aw.len   = (r1[22:19] == 4'hF) ? 8'(r1[24:23]) + 8'd1 : 8'd0;

        // Give every new store the size asked for, as a single transfer
        if (store_size_i != '0) begin
          next_req.aw.size = store_size_i;
          next_req.aw.len  = 8'd0;
        end

        next_req.w.data = r2;
        next_req.w.strb = r1[25] && r1[26] ? r2[3:0] : size_strobes(addr[1:0], size);
        next_req.w.last = (next_req.aw.len == '0);
      end

      // Read address
      if (read_handshake) begin
        read_queue[read_tail_q] <= '{
            id: req_q.ar.id,
            len: req_q.ar.len,
            word_addr: req_q.ar.addr[AddrWidth-1:2],
            tolerant: squash_i
        };
        read_tail_q <= read_tail_q + 1'b1;
        reads_owed++;
        next_req.ar_valid = 1'b0;
      end

      if (!next_req.ar_valid && run_i && r0[3:2] != 2'd0 && reads_owed < MaxReads) begin
        automatic logic [1:0] size = r3[14:13];
        next_req.ar_valid = 1'b1;
        next_req.ar       = '0;
        next_req.ar.id    = r3[18:15];
        next_req.ar.addr  = pick_address(r3, size);
        next_req.ar.size  = (size == 2'd3) ? 3'd2 : 3'(size);
        next_req.ar.burst = AxiBurstIncr;
        next_req.ar.len   = (r3[22:19] == 4'hF) ? 8'(r3[24:23]) + 8'd1 : 8'd0;
      end

      // Response readys, random only while running, low while asked to hold
      next_req.b_ready = !hold_ready_i && !hold_b_ready_i && (!run_i || r0[6:4] != 3'd0);
      next_req.r_ready = !hold_ready_i && !hold_r_ready_i && (!run_i || r0[9:7] != 3'd0);
      req_q <= next_req;

      // Commit records; stores commit in order after their handshake
      if (squash_i) begin
        store_head = store_tail;
        stores_waiting = 0;
      end
      commit_q <= '0;
      if (bypass_commit) begin
        pc_q <= pc_q + 4;
        stores_committed_q <= stores_committed_q + 1;
      end else if ((run_i || stores_waiting_q != 0) && !squash_i && r0[11:10] != 2'd0) begin
        // A halting core still commits the stores it has issued
        automatic srr_commit_t commit = '0;
        commit.valid    = 1'b1;
        commit.pc       = pc_q;
        commit.next_pc  = pc_q + 4;
        commit.insn     = r4;
        commit.rd       = r4[11:7];
        commit.rd_value = r2;
        if (stores_waiting_q != 0 && stores_waiting != 0 && (r0[12] || r0[15] || !run_i)) begin
          commit.insn        = 32'h0000_2023;
          commit.rd          = '0;
          commit.rd_value    = '0;
          commit.store_valid = 1'b1;
          commit.store_addr  = store_queue[store_head].addr;
          commit.store_data  = store_queue[store_head].data;
          commit.store_strb  = store_queue[store_head].strb;
          store_head         = store_head + 1'b1;
          stores_waiting--;
          stores_committed_q <= stores_committed_q + 1;
        end
        commit_q <= commit;
        pc_q     <= pc_q + 4;
      end
      bypass_q         <= r0[14:13] == 2'd0;
      store_head_q     <= store_head;
      store_tail_q     <= store_tail;
      stores_waiting_q <= stores_waiting;
      writes_owed_q    <= writes_owed;
      reads_owed_q     <= reads_owed;
    end
  end

  initial begin
    errors_q           = 0;
    writes_done_q      = 0;
    reads_done_q       = 0;
    stores_committed_q = 0;
  end

endmodule
