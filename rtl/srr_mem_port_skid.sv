// Memory port skid buffer

module srr_mem_port_skid #(
    parameter int unsigned Width = 8
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             in_valid_i,
    input  logic [Width-1:0] in_data_i,
    output logic             in_ready_o,
    output logic             out_valid_o,
    output logic [Width-1:0] out_data_o,
    input  logic             out_ready_i
);

  logic             main_valid_q;
  logic [Width-1:0] main_data_q;
  logic             skid_valid_q;
  logic [Width-1:0] skid_data_q;
  logic             in_ready_q;
  logic             push;
  logic             main_free;
  logic             main_load;
  logic             skid_load;
  logic             skid_valid_d;

  assign push = in_valid_i && in_ready_q;
  assign main_free = !main_valid_q || out_ready_i;

  // Refill the output register from the skid entry first, to keep the order
  assign main_load = main_free && (skid_valid_q || push);
  assign skid_load = push && !main_free;
  assign skid_valid_d = skid_load || (skid_valid_q && !main_free);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      main_valid_q <= 1'b0;
    end else if (main_free) begin
      main_valid_q <= skid_valid_q || push;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      main_data_q <= '0;
    end else if (main_load) begin
      main_data_q <= skid_valid_q ? skid_data_q : in_data_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_valid_q <= 1'b0;
    end else begin
      skid_valid_q <= skid_valid_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_data_q <= '0;
    end else if (skid_load) begin
      skid_data_q <= in_data_i;
    end
  end

  // Ready is a flop so that nothing is accepted during reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_ready_q <= 1'b0;
    end else begin
      in_ready_q <= !skid_valid_d;
    end
  end

  assign in_ready_o  = in_ready_q;
  assign out_valid_o = main_valid_q;
  assign out_data_o  = main_data_q;

endmodule
