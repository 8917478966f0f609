// Formal property macros

// Sby reads immediate assertions only, Verilator runs the concurrent form on random stimulus
`ifdef FORMAL
`define SRR_PROVE(name, clk, enable, expr) \
  always_ff @(posedge clk) begin \
    if (enable) begin \
      name: assert (expr); \
    end \
  end
`define SRR_REACH(name, clk, enable, expr) \
  always_ff @(posedge clk) begin \
    if (enable) begin \
      name: cover (expr); \
    end \
  end
`else
`define SRR_PROVE(name, clk, enable, expr) \
  name: assert property (@(posedge clk) (enable) |-> (expr));
`define SRR_REACH(name, clk, enable, expr) \
  name: cover property (@(posedge clk) (enable) && (expr));
`endif

// Start every trace in reset; a reset may come again at any later cycle
`ifdef FORMAL
`define SRR_RESET_FIRST(clk, rst_n) \
  logic formal_init_q = 1'b1; \
  always_ff @(posedge clk) formal_init_q <= 1'b0; \
  always_comb begin \
    if (formal_init_q) begin \
      assume (!rst_n); \
    end \
  end
`else
`define SRR_RESET_FIRST(clk, rst_n)
`endif
