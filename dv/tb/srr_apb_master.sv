// APB4 master

module srr_apb_master
  import srr_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    output srr_apb_req_t apb_req_o,
    input  srr_apb_rsp_t apb_rsp_i
);

  localparam int unsigned TransferTimeout = 1000;

  srr_apb_req_t request;
  srr_apb_rsp_t response_q;
  logic access_q;
  bit busy;

  initial begin
    request = '0;
    busy = 1'b0;
  end

  // Sample the response at every rising edge; tasks read it at the following falling edge
  always_ff @(posedge clk_i) begin
    response_q <= apb_rsp_i;
    access_q   <= apb_req_o.psel && apb_req_o.penable;
  end

  assign apb_req_o = rst_ni ? request : '0;

  // Setup and access phase of one transfer, from the falling edge the caller is at to the falling
  // edge after its completion, where the next setup phase can follow with no idle cycle
  task automatic phases(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                        output logic [31:0] rdata, output logic slverr);
    int unsigned waited;

    // Setup phase
    request.psel = 1'b1;
    request.penable = 1'b0;
    request.pwrite = write;
    request.paddr = addr;
    request.pwdata = write ? wdata : 32'h0000_0000;
    request.pstrb = write ? 4'b1111 : 4'b0000;
    request.pprot = 3'b000;

    // Access phase until PREADY
    @(negedge clk_i);
    request.penable = 1'b1;
    waited = 0;
    rdata = '0;
    slverr = 1'b1;
    forever begin
      @(negedge clk_i);
      if (!rst_ni) begin
        $display("[%0t] APB transfer to %03x cut by reset", $time, addr);
        break;
      end
      if (access_q && response_q.pready) begin
        rdata  = response_q.prdata;
        slverr = response_q.pslverr;
        break;
      end
      waited++;
      if (waited > TransferTimeout) begin
        $display("[%0t] ERROR: APB transfer to %03x never got PREADY", $time, addr);
        break;
      end
    end
  endtask

  // Run one transfer; requests change only at falling edges
  task automatic transfer(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                          output logic [31:0] rdata, output logic slverr);
    while (busy) begin
      @(negedge clk_i);
    end
    busy = 1'b1;
    @(negedge clk_i);
    phases(write, addr, wdata, rdata, slverr);
    request = '0;
    busy = 1'b0;
  endtask

  // Run writes back to back: each setup phase falls in the cycle after the previous access
  // phase. A reset stops the chain, and the writes not run return slverr high.
  task automatic write_chain(input logic [11:0] addr[], input logic [31:0] data[],
                             output logic slverr[]);
    logic [31:0] unused;
    slverr = new[addr.size()];
    foreach (slverr[index]) begin
      slverr[index] = 1'b1;
    end
    while (busy) begin
      @(negedge clk_i);
    end
    busy = 1'b1;
    @(negedge clk_i);
    foreach (addr[index]) begin
      phases(1'b1, addr[index], data[index], unused, slverr[index]);
      if (!rst_ni) begin
        break;
      end
    end
    request = '0;
    busy = 1'b0;
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] data, output logic slverr);
    logic [31:0] unused;
    transfer(1'b1, addr, data, unused, slverr);
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data, output logic slverr);
    transfer(1'b0, addr, '0, data, slverr);
  endtask

endmodule
