// Free-output RAM for the proofs

// Every read returns any value, so a proof holds for every word the macro could return
module srr_ram_1p #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 40
) (
    input  logic                     clk_i,
    input  logic                     req_i,
    input  logic                     write_i,
    input  logic [$clog2(Depth)-1:0] addr_i,
    input  logic [        Width-1:0] wdata_i,
    output logic [        Width-1:0] rdata_o
);

  (* anyseq *) logic [Width-1:0] read_data;

  assign rdata_o = read_data;

  logic unused_inputs;
  assign unused_inputs = ^{clk_i, req_i, write_i, addr_i, wdata_i};

endmodule
