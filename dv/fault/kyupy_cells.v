// Yosys gates to kyupy primitives

module \$_NOT_ (input A, output Y); INV1 _TECHMAP_REPLACE_ (.i0(A), .o(Y)); endmodule
module \$_BUF_ (input A, output Y); BUF1 _TECHMAP_REPLACE_ (.i0(A), .o(Y)); endmodule
module \$_AND_ (input A, B, output Y); AND2 _TECHMAP_REPLACE_ (.i0(A), .i1(B), .o(Y)); endmodule
module \$_NAND_ (input A, B, output Y); NAND2 _TECHMAP_REPLACE_ (.i0(A), .i1(B), .o(Y)); endmodule
module \$_OR_ (input A, B, output Y); OR2 _TECHMAP_REPLACE_ (.i0(A), .i1(B), .o(Y)); endmodule
module \$_NOR_ (input A, B, output Y); NOR2 _TECHMAP_REPLACE_ (.i0(A), .i1(B), .o(Y)); endmodule
module \$_XOR_ (input A, B, output Y); XOR2 _TECHMAP_REPLACE_ (.i0(A), .i1(B), .o(Y)); endmodule
module \$_XNOR_ (input A, B, output Y); XNOR2 _TECHMAP_REPLACE_ (.i0(A), .i1(B), .o(Y)); endmodule
module \$_MUX_ (input A, B, S, output Y); MUX21 _TECHMAP_REPLACE_ (.i0(A), .i1(B), .i2(S), .o(Y)); endmodule
