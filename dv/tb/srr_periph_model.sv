// Peripheral model with side effects

module srr_periph_model (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        device_valid_i,
    input  logic        device_write_i,
    input  logic [11:0] device_offset_i,
    input  logic [31:0] device_wdata_i,
    input  logic [ 3:0] device_strb_i,
    output logic [31:0] device_rdata_o
);

  import srr_tb_pkg::*;

  // Register state
  logic [31:0] fifo[$];
  logic [31:0] events_q;
  logic [31:0] sequence_q;
  logic [31:0] scratch_q;

  // Counters and access log
  longint unsigned side_effects;
  longint unsigned reads;
  longint unsigned writes;
  longint unsigned fifo_pushes;
  longint unsigned fifo_pops;
  srr_periph_access_t access_log[$];

  function automatic logic [31:0] merge(logic [31:0] old_value, logic [31:0] data,
                                        logic [3:0] strb);
    logic [31:0] value;
    value = old_value;
    for (int lane = 0; lane < 4; lane++) begin
      if (strb[lane]) begin
        value[8*lane+:8] = data[8*lane+:8];
      end
    end
    return value;
  endfunction

  // Read value of the register addressed this cycle
  always_comb begin
    case ({
      device_offset_i[11:2], 2'b00
    })
      PeriphFifo:     device_rdata_o = (fifo.size() > 0) ? fifo[0] : 32'h0000_0000;
      PeriphEvents:   device_rdata_o = events_q;
      PeriphSequence: device_rdata_o = sequence_q + 32'd1;
      PeriphScratch:  device_rdata_o = scratch_q;
      default:        device_rdata_o = 32'h0000_0000;
    endcase
  end

  // Apply side effects; a plain always block with blocking updates, because tasks share the
  // FIFO and the log
  /* verilator lint_off BLKSEQ */
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo.delete();
      events_q   <= '0;
      sequence_q <= '0;
      scratch_q  <= '0;
    end else if (device_valid_i) begin
      access_log.push_back('{write: device_write_i, offset: device_offset_i,
                           data: device_write_i ? device_wdata_i : device_rdata_o});
      if (device_write_i) begin
        writes++;
      end else begin
        reads++;
      end
      case ({
        device_offset_i[11:2], 2'b00
      })
        PeriphFifo: begin
          side_effects++;
          if (device_write_i) begin
            fifo.push_back(merge(32'h0000_0000, device_wdata_i, device_strb_i));
            fifo_pushes++;
            events_q <= events_q + 32'd1;
          end else if (fifo.size() > 0) begin
            void'(fifo.pop_front());
            fifo_pops++;
          end
        end
        PeriphEvents: begin
          side_effects++;
          if (!device_write_i) begin
            events_q <= '0;
          end
        end
        PeriphSequence: begin
          side_effects++;
          if (!device_write_i) begin
            sequence_q <= sequence_q + 32'd1;
          end
        end
        PeriphScratch: begin
          if (device_write_i) begin
            scratch_q <= merge(scratch_q, device_wdata_i, device_strb_i);
          end
        end
        default: side_effects++;
      endcase
    end
  end
  /* verilator lint_on BLKSEQ */

  task automatic push_fifo(input logic [31:0] data);
    fifo.push_back(data);
  endtask

  task automatic clear_counters();
    side_effects = 0;
    reads = 0;
    writes = 0;
    fifo_pushes = 0;
    fifo_pops = 0;
    access_log.delete();
  endtask

  function automatic int unsigned log_size();
    return access_log.size();
  endfunction

  task automatic log_entry(input int unsigned index, output logic write, output logic [11:0] offset,
                           output logic [31:0] data);
    write  = access_log[index].write;
    offset = access_log[index].offset;
    data   = access_log[index].data;
  endtask

endmodule
