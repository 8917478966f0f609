// AXI4 memory with a write-order scoreboard for the drain testbench

module srr_drain_tb_memory
  import srr_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  srr_axi_req_t req_i,
    output srr_axi_rsp_t rsp_o,
    input  int unsigned  ready_percent_i,
    input  int unsigned  write_latency_i,
    input  int unsigned  outstanding_limit_i,
    output int unsigned  completed_o        [NumContexts]
);

  // Address map of the testbench: bit 28 names the ring, bit 29 a device word
  localparam int unsigned RingBit = 28;
  localparam int unsigned DeviceBit = 29;

  typedef struct {
    srr_word_addr_t word_addr;
    srr_word_t      data;
    srr_strb_t      mask;
    logic           device;
    int unsigned    order;
  } expected_t;

  typedef struct {
    srr_axi_ax_t aw;
    longint      cycle;
  } write_t;

  typedef struct {
    longint      due;
    logic [1:0]  resp;
    int unsigned ring;
    int unsigned beats;
    logic        device;
  } response_t;

  typedef struct {
    longint      due;
    srr_axi_ax_t ar;
  } read_t;

  expected_t   expected_q         [      NumContexts] [$];
  int unsigned pushed             [      NumContexts];
  int unsigned validated          [      NumContexts];
  write_t      aw_q               [                $];
  srr_axi_w_t  w_q                [                $];
  response_t   b_q                [                $];
  read_t       r_q                [                $];
  srr_addr_t   error_addr_q       [                $];
  int unsigned outstanding;
  logic        device_outstanding;
  longint      cycle;

  // Error ranges, byte addresses, end exclusive
  srr_addr_t   slverr_base;
  srr_addr_t   slverr_end;
  srr_addr_t   decerr_base;
  srr_addr_t   decerr_end;

  // AWREADY or WREADY held low while set
  logic        aw_block;
  logic        w_block;

  // Statistics
  int unsigned beats_written;
  int unsigned transactions;
  int unsigned burst_histogram    [DrainBurstMax + 1];
  longint      first_w_cycle;
  longint      last_w_cycle;
  int unsigned reads_answered;
  int unsigned errors;

  initial begin
    slverr_base = '0;
    slverr_end  = '0;
    decerr_base = '0;
    decerr_end  = '0;
    aw_block    = 1'b0;
    w_block     = 1'b0;
    errors      = 0;
  end

  function automatic srr_word_t read_pattern(srr_addr_t addr);
    return addr ^ 32'h5a5a_0000;
  endfunction

  // Scoreboard entries, in the order the journal allocates them
  function automatic void expect_write(int unsigned ring, srr_word_addr_t word_addr,
                                       srr_word_t data, srr_strb_t mask, logic device);
    expected_q[ring].push_back('{word_addr, data, mask, device, pushed[ring]});
    pushed[ring]++;
  endfunction

  function automatic void validate(int unsigned ring);
    validated[ring] = pushed[ring];
  endfunction

  function automatic int unsigned expected_left(int unsigned ring);
    return expected_q[ring].size();
  endfunction

  function automatic int unsigned next_order(int unsigned ring);
    return (expected_q[ring].size() == 0) ? pushed[ring] : expected_q[ring][0].order;
  endfunction

  // No AW, W beat or B left in the write channels
  function automatic bit write_side_idle();
    return aw_q.size() == 0 && w_q.size() == 0 && outstanding == 0 && !rsp_o.b_valid;
  endfunction

  function automatic void clear_statistics();
    beats_written  = 0;
    transactions   = 0;
    first_w_cycle  = -1;
    last_w_cycle   = -1;
    reads_answered = 0;
    for (int length = 0; length <= DrainBurstMax; length++) begin
      burst_histogram[length] = 0;
    end
  endfunction

  function automatic void fail(string message);
    $display("[%0d] memory: ERROR %s", cycle, message);
    errors++;
  endfunction

  // Check one beat against the oldest expected entry of its ring
  function automatic void check_beat(srr_axi_ax_t aw, int unsigned beat, srr_axi_w_t w);
    srr_addr_t   addr;
    int unsigned ring;
    logic        device;
    expected_t   entry;
    addr   = aw.addr + 32'(4 * beat);
    ring   = int'(addr[RingBit]);
    device = addr[DeviceBit];
    if (w.last != (beat == int'(aw.len))) begin
      fail($sformatf(
           "last is %0d on beat %0d of a %0d-beat burst at %h", w.last, beat, aw.len + 1, aw.addr));
    end
    if (expected_q[ring].size() == 0) begin
      fail($sformatf(
           "write to %h data %h strb %b in ring %0d, nothing expected", addr, w.data, w.strb, ring
           ));
      return;
    end
    entry = expected_q[ring].pop_front();
    if (entry.order >= validated[ring]) begin
      fail($sformatf("ring %0d entry %0d written before validation", ring, entry.order));
    end
    if (entry.word_addr != addr[AddrWidth-1:2] || entry.data != w.data || entry.mask != w.strb ||
        entry.device != device) begin
      fail($sformatf(
           "ring %0d entry %0d: expected %h data %h strb %b, got %h data %h strb %b",
           ring,
           entry.order,
           {
             entry.word_addr, 2'b00
           },
           entry.data,
           entry.mask,
           addr,
           w.data,
           w.strb
           ));
    end
    beats_written++;
  endfunction

  // Check a whole transaction and schedule its B
  function automatic void complete(write_t write);
    logic        [1:0] resp;
    logic              device;
    int unsigned       beats;
    beats  = int'(write.aw.len) + 1;
    device = write.aw.addr[DeviceBit];
    if (write.aw.burst != AxiBurstIncr || write.aw.size != 3'd2 || write.aw.id != MemWriteId) begin
      fail($sformatf(
           "AW at %h: burst %0d size %0d id %0d",
           write.aw.addr,
           write.aw.burst,
           write.aw.size,
           write.aw.id
           ));
    end
    if (beats > DrainBurstMax || (device && beats != 1)) begin
      fail($sformatf("AW at %h has %0d beats", write.aw.addr, beats));
    end
    if (12'(write.aw.addr[11:2]) + 12'(beats - 1) > 12'h3ff) begin
      fail($sformatf("burst at %h with %0d beats crosses a page", write.aw.addr, beats));
    end
    if ((write.aw.cache == 4'b0000) != device) begin
      fail($sformatf("AW at %h has cache %b", write.aw.addr, write.aw.cache));
    end
    for (int beat = 0; beat < beats; beat++) begin
      check_beat(write.aw, beat, w_q.pop_front());
    end
    resp = AxiRespOkay;
    if (write.aw.addr >= slverr_base && write.aw.addr < slverr_end) begin
      resp = AxiRespSlverr;
    end else if (write.aw.addr >= decerr_base && write.aw.addr < decerr_end) begin
      resp = AxiRespDecerr;
    end
    if (resp != AxiRespOkay) begin
      error_addr_q.push_back(write.aw.addr);
    end
    transactions++;
    burst_histogram[beats]++;
    b_q.push_back('{cycle + longint'(write_latency_i), resp, int'(write.aw.addr[RingBit]), beats,
                  device});
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int ring = 0; ring < NumContexts; ring++) begin
        expected_q[ring].delete();
        pushed[ring]      = 0;
        validated[ring]   = 0;
        completed_o[ring] = 0;
      end
      aw_q.delete();
      w_q.delete();
      b_q.delete();
      r_q.delete();
      error_addr_q.delete();
      outstanding        = 0;
      device_outstanding = 1'b0;
      cycle              = 0;
      rsp_o <= '0;
    end else begin
      cycle++;

      // B handshake
      if (rsp_o.b_valid && req_i.b_ready) begin
        response_t response;
        response = b_q.pop_front();
        completed_o[response.ring] += response.beats;
        outstanding--;
        if (response.device) begin
          device_outstanding = 1'b0;
        end
      end

      // AW handshake; a device write must find nothing outstanding
      if (req_i.aw_valid && rsp_o.aw_ready) begin
        if (device_outstanding) begin
          fail($sformatf("AW at %h while a device write is outstanding", req_i.aw.addr));
        end
        if (req_i.aw.addr[DeviceBit] && outstanding != 0) begin
          fail($sformatf("device AW at %h with %0d writes outstanding", req_i.aw.addr, outstanding
               ));
        end
        aw_q.push_back('{req_i.aw, cycle});
        outstanding++;
        device_outstanding = device_outstanding || req_i.aw.addr[DeviceBit];
      end

      // W handshake
      if (req_i.w_valid && rsp_o.w_ready) begin
        w_q.push_back(req_i.w);
        if (first_w_cycle < 0) begin
          first_w_cycle = cycle;
        end
        last_w_cycle = cycle;
      end

      // Complete transactions whose beats are all in
      while (aw_q.size() != 0 && w_q.size() > int'(aw_q[0].aw.len)) begin
        complete(aw_q.pop_front());
      end

      // AR handshake and R
      if (req_i.ar_valid && rsp_o.ar_ready) begin
        r_q.push_back('{cycle + longint'($urandom_range(12, 2)), req_i.ar});
      end
      if (rsp_o.r_valid && req_i.r_ready) begin
        void'(r_q.pop_front());
        reads_answered++;
      end

      // Drive the next cycle
      rsp_o.aw_ready <= ($urandom_range(
          99
      ) < ready_percent_i) && (outstanding < outstanding_limit_i) && !aw_block;
      rsp_o.w_ready <= ($urandom_range(99) < ready_percent_i) && !w_block;
      rsp_o.ar_ready <= $urandom_range(99) < ready_percent_i;
      if (!(rsp_o.b_valid && !req_i.b_ready)) begin
        if (b_q.size() != 0 && b_q[0].due <= cycle && $urandom_range(99) < ready_percent_i) begin
          rsp_o.b_valid <= 1'b1;
          rsp_o.b       <= '{id: MemWriteId, resp: b_q[0].resp};
        end else begin
          rsp_o.b_valid <= 1'b0;
        end
      end
      if (!(rsp_o.r_valid && !req_i.r_ready)) begin
        if (r_q.size() != 0 && r_q[0].due <= cycle && $urandom_range(99) < ready_percent_i) begin
          rsp_o.r_valid <= 1'b1;
          rsp_o.r <= '{
              id: r_q[0].ar.id,
              data: read_pattern(r_q[0].ar.addr),
              resp: AxiRespOkay,
              last: 1'b1
          };
        end else begin
          rsp_o.r_valid <= 1'b0;
        end
      end
    end
  end

endmodule
