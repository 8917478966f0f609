// AXI4 slave memory model

module srr_axi_mem
  import srr_pkg::*;
#(
    parameter int unsigned NumErrorRanges = 4,
    parameter int unsigned QueueLimit = 16
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         split_i,
    input  srr_axi_req_t axi_req_i,
    output srr_axi_rsp_t axi_rsp_o,

    // Peripheral access, one per cycle
    output logic        device_valid_o,
    output logic        device_write_o,
    output logic [11:0] device_offset_o,
    output logic [31:0] device_wdata_o,
    output logic [ 3:0] device_strb_o,
    input  logic [31:0] device_rdata_i
);

  // Burst in progress on the write or read side
  typedef struct packed {
    logic [AxiIdWidth-1:0] id;
    logic [31:0]           addr;
    logic [7:0]            len;
    logic [2:0]            size;
    logic [1:0]            burst;
    logic [7:0]            beat;
    logic [1:0]            resp;
    longint unsigned       due;
  } burst_t;

  typedef struct packed {
    logic [AxiIdWidth-1:0] id;
    logic [1:0]            resp;
    longint unsigned       due;
  } b_entry_t;

  // Storage, word addressed
  logic [31:0] memory[logic [29:0]];

  // Timing knobs
  int unsigned read_latency_min = 2;
  int unsigned read_latency_max = 12;
  int unsigned write_latency = 20;
  int unsigned write_outstanding = 8;
  int unsigned ready_percent = 70;
  bit aw_hold = 1'b0;
  logic [31:0] random_state = 32'h1234_5678;

  // Error ranges
  logic [31:0] error_base[NumErrorRanges];
  logic [31:0] error_size[NumErrorRanges];
  logic [1:0] error_resp[NumErrorRanges];

  // Counters
  longint unsigned write_beats;
  longint unsigned write_bursts;
  longint unsigned reads;
  int unsigned peak_writes_outstanding;
  int unsigned error_responses;
  int unsigned protocol_errors;
  int unsigned assertion_failures;
  int unsigned order_errors;
  longint unsigned cycle;

  // Beats applied per word, error and device beats included
  int unsigned word_writes[logic [29:0]];

  // Addresses of the accepted writes still waiting for their B, oldest first
  logic [31:0] write_addresses[$];
  logic ar_waiting_q;

  // Channel state
  burst_t aw_queue[$];
  logic [36:0] w_queue[$];
  b_entry_t b_queue[$];
  burst_t read_queue[$];
  int unsigned writes_outstanding;
  logic aw_ready_q;
  logic w_ready_q;
  logic ar_ready_q;
  logic b_valid_q;
  srr_axi_b_t b_q;
  logic r_valid_q;
  srr_axi_r_t r_q;
  logic device_valid_q;
  logic device_write_q;
  logic [11:0] device_offset_q;
  logic [31:0] device_wdata_q;
  logic [3:0] device_strb_q;
  logic device_read_wait_q;
  logic [AxiIdWidth-1:0] device_read_id_q;
  logic device_read_last_q;

  initial begin
    for (int index = 0; index < NumErrorRanges; index++) begin
      error_base[index] = '0;
      error_size[index] = '0;
      error_resp[index] = AxiRespSlverr;
    end
  end

  // Helpers take whole addresses and bursts and use the fields they need
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic chance(int unsigned percent);
    return (srr_tb_pkg::xorshift32(random_state) % 100) < percent;
  endfunction

  function automatic int unsigned draw_range(int unsigned low, int unsigned high);
    if (high <= low) begin
      return low;
    end
    return low + (srr_tb_pkg::xorshift32(random_state) % (high - low + 1));
  endfunction

  function automatic logic is_device(logic [31:0] addr);
    return (addr >= srr_tb_pkg::DeviceBase) &&
        (addr - srr_tb_pkg::DeviceBase < srr_tb_pkg::DeviceSize);
  endfunction

  // Context of a write: -1 where the address does not tell, which counts for both contexts
  function automatic int write_context(logic [31:0] addr);
    if (!split_i) begin
      return 0;
    end
    if (addr - srr_tb_pkg::ProgramBase0 < srr_tb_pkg::ProgramWindowSize) begin
      return 0;
    end
    if (addr - srr_tb_pkg::ProgramBase1 < srr_tb_pkg::ProgramWindowSize) begin
      return 1;
    end
    return -1;
  endfunction

  function automatic int read_context(logic [AxiIdWidth-1:0] id);
    return (split_i && id == MemReadIdBase + 1) ? 1 : 0;
  endfunction

  function automatic bit same_context(logic [31:0] addr, logic [AxiIdWidth-1:0] id);
    return write_context(addr) < 0 || write_context(addr) == read_context(id);
  endfunction

  function automatic logic [1:0] range_resp(logic [31:0] addr);
    for (int index = 0; index < NumErrorRanges; index++) begin
      if (error_size[index] != 0 && addr >= error_base[index] &&
          addr - error_base[index] < error_size[index]) begin
        return error_resp[index];
      end
    end
    return AxiRespOkay;
  endfunction

  function automatic logic [31:0] beat_address(burst_t burst);
    logic [31:0] bytes;
    bytes = 32'd1 << burst.size;
    if (burst.burst == AxiBurstFixed || burst.beat == 0) begin
      return burst.addr;
    end
    return (burst.addr & ~(bytes - 1)) + bytes * burst.beat;
  endfunction

  function automatic logic [31:0] read_word(logic [31:0] addr);
    if (memory.exists(addr[31:2])) begin
      return memory[addr[31:2]];
    end
    return 32'h0000_0000;
  endfunction

  function automatic void write_word(logic [31:0] addr, logic [31:0] data);
    memory[addr[31:2]] = data;
  endfunction

  function automatic void write_strobed(logic [31:0] addr, logic [31:0] data, logic [3:0] strb);
    logic [31:0] word;
    word = read_word(addr);
    for (int lane = 0; lane < 4; lane++) begin
      if (strb[lane]) begin
        word[8*lane+:8] = data[8*lane+:8];
      end
    end
    memory[addr[31:2]] = word;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Channel behavior; a plain always block with blocking updates, because tasks share its
  // queues and counters
  /* verilator lint_off BLKSEQ */
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_queue.delete();
      w_queue.delete();
      b_queue.delete();
      read_queue.delete();
      write_addresses.delete();
      word_writes.delete();
      ar_waiting_q = 1'b0;
      order_errors = 0;
      writes_outstanding <= 0;
      aw_ready_q <= 1'b0;
      w_ready_q <= 1'b0;
      ar_ready_q <= 1'b0;
      b_valid_q <= 1'b0;
      b_q <= '0;
      r_valid_q <= 1'b0;
      r_q <= '0;
      device_valid_q <= 1'b0;
      device_write_q <= 1'b0;
      device_offset_q <= '0;
      device_wdata_q <= '0;
      device_strb_q <= '0;
      device_read_wait_q <= 1'b0;
      device_read_id_q <= '0;
      device_read_last_q <= 1'b0;
      write_beats = 0;
      write_bursts = 0;
      reads = 0;
      peak_writes_outstanding = 0;
      error_responses = 0;
    end else begin
      automatic int unsigned outstanding = writes_outstanding;
      automatic logic device_busy = 1'b0;
      automatic logic r_free;
      automatic logic b_free;

      device_valid_q <= 1'b0;

      // Check a newly presented device read against every earlier write of its context. Its B
      // must have been taken in an earlier cycle, so this runs before the B handshake below.
      if (axi_req_i.ar_valid && !ar_waiting_q && is_device(axi_req_i.ar.addr)) begin
        automatic int unsigned waiting = 0;
        foreach (write_addresses[index]) begin
          if (same_context(write_addresses[index], axi_req_i.ar.id)) begin
            waiting++;
          end
        end
        if (axi_req_i.aw_valid && same_context(axi_req_i.aw.addr, axi_req_i.ar.id)) begin
          waiting++;
        end
        if (waiting != 0) begin
          order_errors++;
          protocol_errors++;
          $display("[%0t] ERROR: memory device read %08x issued before the B of %0d earlier writes",
                   $time, axi_req_i.ar.addr, waiting);
        end
      end
      ar_waiting_q = axi_req_i.ar_valid && !ar_ready_q;

      // Accept requests
      if (axi_req_i.aw_valid && aw_ready_q) begin
        write_addresses.push_back(axi_req_i.aw.addr);
        aw_queue.push_back('{id: axi_req_i.aw.id, addr: axi_req_i.aw.addr, len: axi_req_i.aw.len,
                           size: axi_req_i.aw.size, burst: axi_req_i.aw.burst, beat: 8'd0,
                           resp: AxiRespOkay, due: 0});
        outstanding++;
        write_bursts++;
        if (outstanding > peak_writes_outstanding) begin
          peak_writes_outstanding = outstanding;
        end
      end
      if (axi_req_i.w_valid && w_ready_q) begin
        w_queue.push_back({axi_req_i.w.data, axi_req_i.w.strb, axi_req_i.w.last});
      end
      if (axi_req_i.ar_valid && ar_ready_q) begin
        read_queue.push_back('{id: axi_req_i.ar.id, addr: axi_req_i.ar.addr,
                             len: axi_req_i.ar.len, size: axi_req_i.ar.size,
                             burst: axi_req_i.ar.burst, beat: 8'd0, resp: AxiRespOkay,
                             due: cycle + 64'(draw_range(read_latency_min, read_latency_max))});
        reads++;
      end

      // Apply one write beat per cycle
      if (aw_queue.size() > 0 && w_queue.size() > 0) begin
        automatic burst_t burst = aw_queue[0];
        automatic logic [36:0] beat = w_queue[0];
        automatic logic [31:0] addr = beat_address(burst);
        automatic logic [1:0] resp = range_resp(addr);
        automatic logic last = (burst.beat == burst.len);
        if (beat[0] != last) begin
          protocol_errors++;
          $display("[%0t] ERROR: memory WLAST %0d on beat %0d of a %0d-beat burst at %08x", $time,
                   beat[0], burst.beat, burst.len + 1, burst.addr);
        end
        if (resp != AxiRespOkay) begin
          burst.resp = resp;
        end else if (is_device(addr)) begin
          device_busy = 1'b1;
          device_valid_q  <= 1'b1;
          device_write_q  <= 1'b1;
          device_offset_q <= addr[11:0];
          device_wdata_q  <= beat[36:5];
          device_strb_q   <= beat[4:1];
        end else begin
          write_strobed(addr, beat[36:5], beat[4:1]);
        end
        word_writes[addr[31:2]] = writes_to(addr) + 1;
        write_beats++;
        void'(w_queue.pop_front());
        if (last) begin
          if (burst.resp != AxiRespOkay) begin
            error_responses++;
          end
          b_queue.push_back('{id: burst.id, resp: burst.resp, due: cycle + 64'(write_latency)});
          void'(aw_queue.pop_front());
        end else begin
          burst.beat++;
          aw_queue[0] = burst;
        end
      end

      // Return B in order
      b_free = !b_valid_q || axi_req_i.b_ready;
      if (b_valid_q && axi_req_i.b_ready) begin
        outstanding--;
        if (write_addresses.size() != 0) begin
          void'(write_addresses.pop_front());
        end
        b_valid_q <= 1'b0;
      end
      if (b_free && b_queue.size() > 0 && b_queue[0].due <= cycle && chance(ready_percent)) begin
        b_valid_q <= 1'b1;
        b_q <= '{id: b_queue[0].id, resp: b_queue[0].resp};
        void'(b_queue.pop_front());
      end

      // Return R in order; a device beat reads the peripheral one cycle before it is shown
      r_free = !r_valid_q || axi_req_i.r_ready;
      if (r_valid_q && axi_req_i.r_ready) begin
        r_valid_q <= 1'b0;
      end
      if (device_read_wait_q) begin
        device_read_wait_q <= 1'b0;
        r_valid_q <= 1'b1;
        r_q <= '{
            id: device_read_id_q,
            data: device_rdata_i,
            resp: AxiRespOkay,
            last: device_read_last_q
        };
      end else if (r_free && read_queue.size() > 0 && read_queue[0].due <= cycle && chance(
              ready_percent
          )) begin
        automatic burst_t burst = read_queue[0];
        automatic logic [31:0] addr = beat_address(burst);
        automatic logic [1:0] resp = range_resp(addr);
        automatic logic shown = 1'b1;
        if (resp == AxiRespOkay && is_device(addr)) begin
          if (device_busy) begin
            shown = 1'b0;
          end else begin
            device_valid_q <= 1'b1;
            device_write_q <= 1'b0;
            device_offset_q <= addr[11:0];
            device_wdata_q <= '0;
            device_strb_q <= '0;
            device_read_wait_q <= 1'b1;
            device_read_id_q <= burst.id;
            device_read_last_q <= (burst.beat == burst.len);
          end
        end else begin
          if (resp != AxiRespOkay) begin
            error_responses++;
          end
          r_valid_q <= 1'b1;
          r_q <= '{
              id: burst.id,
              data: (resp == AxiRespOkay) ? read_word(addr) : 32'h0000_0000,
              resp: resp,
              last: burst.beat == burst.len
          };
        end
        if (shown) begin
          if (burst.beat == burst.len) begin
            void'(read_queue.pop_front());
          end else begin
            burst.beat++;
            read_queue[0] = burst;
          end
        end
      end

      // Draw the readys of the next cycle
      writes_outstanding <= outstanding;
      aw_ready_q <= chance(
          ready_percent
      ) && !aw_hold && (outstanding < write_outstanding) && (aw_queue.size() < QueueLimit);
      w_ready_q <= chance(ready_percent) && (w_queue.size() < QueueLimit);
      ar_ready_q <= chance(ready_percent) && (read_queue.size() < QueueLimit);
    end
  end
  /* verilator lint_on BLKSEQ */

  always_ff @(posedge clk_i) begin
    cycle <= cycle + 1;
  end

  always_comb begin
    axi_rsp_o          = '0;
    axi_rsp_o.aw_ready = aw_ready_q;
    axi_rsp_o.w_ready  = w_ready_q;
    axi_rsp_o.ar_ready = ar_ready_q;
    axi_rsp_o.b_valid  = b_valid_q;
    axi_rsp_o.b        = b_q;
    axi_rsp_o.r_valid  = r_valid_q;
    axi_rsp_o.r        = r_q;
  end

  assign device_valid_o  = device_valid_q;
  assign device_write_o  = device_write_q;
  assign device_offset_o = device_offset_q;
  assign device_wdata_o  = device_wdata_q;
  assign device_strb_o   = device_strb_q;

  // Master-side protocol checks; they sample the reset synchronously through disable iff
  /* verilator lint_off SYNCASYNCNET */
  property stable_until_ready(logic valid, logic ready, logic [48:0] payload);
    @(posedge clk_i) disable iff (!rst_ni) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  assert property (stable_until_ready(
      axi_req_i.aw_valid,
      axi_rsp_o.aw_ready,
      {
        axi_req_i.aw.addr, axi_req_i.aw.len, axi_req_i.aw.size, axi_req_i.aw.burst, axi_req_i.aw.id
      }
  ))
  else begin
    assertion_failures++;
    $display("[%0t] ERROR: memory AW dropped or changed before AWREADY", $time);
  end

  assert property (stable_until_ready(
      axi_req_i.w_valid,
      axi_rsp_o.w_ready,
      {
        12'd0, axi_req_i.w.data, axi_req_i.w.strb, axi_req_i.w.last
      }
  ))
  else begin
    assertion_failures++;
    $display("[%0t] ERROR: memory W dropped or changed before WREADY", $time);
  end

  assert property (stable_until_ready(
      axi_req_i.ar_valid,
      axi_rsp_o.ar_ready,
      {
        axi_req_i.ar.addr, axi_req_i.ar.len, axi_req_i.ar.size, axi_req_i.ar.burst, axi_req_i.ar.id
      }
  ))
  else begin
    assertion_failures++;
    $display("[%0t] ERROR: memory AR dropped or changed before ARREADY", $time);
  end

  // Bursts stay inside one 4 KiB page and use INCR or FIXED
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_i.aw_valid |-> axi_req_i.aw.burst != 2'b10 && axi_req_i.aw.size <= 3'd2 &&
      ({20'd0, axi_req_i.aw.addr[11:0]} + ({24'd0, axi_req_i.aw.len} << axi_req_i.aw.size))
      < 32'd4096)
  else begin
    assertion_failures++;
    $display("[%0t] ERROR: memory AW burst %08x len %0d size %0d leaves its page", $time,
             axi_req_i.aw.addr, axi_req_i.aw.len, axi_req_i.aw.size);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_i.ar_valid |-> axi_req_i.ar.burst != 2'b10 && axi_req_i.ar.size <= 3'd2 &&
      ({20'd0, axi_req_i.ar.addr[11:0]} + ({24'd0, axi_req_i.ar.len} << axi_req_i.ar.size))
      < 32'd4096)
  else begin
    assertion_failures++;
    $display("[%0t] ERROR: memory AR burst %08x len %0d size %0d leaves its page", $time,
             axi_req_i.ar.addr, axi_req_i.ar.len, axi_req_i.ar.size);
  end

  /* verilator lint_on SYNCASYNCNET */

  // Knobs and backdoor
  task automatic load_hex(input string file, output int count);
    logic [39:0] bytes[$];
    count = srr_tb_pkg::read_hex(file, bytes);
    foreach (bytes[index]) begin
      write_strobed(bytes[index][39:8], {4{bytes[index][7:0]}}, 4'b0001 << bytes[index][9:8]);
    end
  endtask

  task automatic clear_range(input logic [31:0] base, input logic [31:0] size);
    for (logic [31:0] addr = base; addr - base < size; addr += 4) begin
      memory.delete(addr[31:2]);
    end
  endtask

  task automatic set_seed(input int unsigned seed);
    random_state = 32'h9E37_79B9 ^ (seed * 32'h85EB_CA6B);
    if (random_state == 0) begin
      random_state = 32'h1234_5678;
    end
  endtask

  task automatic set_read_latency(input int unsigned low, input int unsigned high);
    read_latency_min = low;
    read_latency_max = high;
  endtask

  task automatic set_write_latency(input int unsigned cycles);
    write_latency = cycles;
  endtask

  task automatic set_write_outstanding(input int unsigned count);
    write_outstanding = count;
  endtask

  task automatic set_ready_percent(input int unsigned percent);
    ready_percent = percent;
  endtask

  // Hold AWREADY low from the next cycle on, while the other channels go on
  task automatic set_aw_hold(input bit hold);
    aw_hold = hold;
  endtask

  task automatic set_error_range(input logic [1:0] index, input logic [31:0] base,
                                 input logic [31:0] size, input logic [1:0] resp);
    error_base[index] = base;
    error_size[index] = size;
    error_resp[index] = resp;
  endtask

  task automatic clear_counters();
    write_beats = 0;
    write_bursts = 0;
    reads = 0;
    peak_writes_outstanding = 0;
    error_responses = 0;
    order_errors = 0;
    word_writes.delete();
  endtask

  // Beats written to the word of addr since the reset or the last clear_counters()
  function automatic int unsigned writes_to(logic [31:0] addr);
    return word_writes.exists(addr[31:2]) ? word_writes[addr[31:2]] : 0;
  endfunction

  function automatic logic write_side_idle();
    return (writes_outstanding == 0) && (aw_queue.size() == 0) && (w_queue.size() == 0) &&
        !axi_req_i.aw_valid && !axi_req_i.w_valid;
  endfunction

endmodule
