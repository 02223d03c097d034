// yosys internal gates to ASAP7 RVT cells

// A multiplexer leaves its select inverter generic, so that opt_merge can
// share one inverter among the muxes of a register or bus.

(* techmap_celltype = "$_BUF_" *)
module hdfe_gate_buf (
    input  A,
    output Y
);
  BUFx2_ASAP7_75t_R u_cell (
      .A(A),
      .Y(Y)
  );
endmodule

(* techmap_celltype = "$_NOT_" *)
module hdfe_gate_not (
    input  A,
    output Y
);
  INVx1_ASAP7_75t_R u_cell (
      .A(A),
      .Y(Y)
  );
endmodule

(* techmap_celltype = "$_AND_" *)
module hdfe_gate_and (
    input  A,
    input  B,
    output Y
);
  AND2x2_ASAP7_75t_R u_cell (
      .A(A),
      .B(B),
      .Y(Y)
  );
endmodule

(* techmap_celltype = "$_NAND_" *)
module hdfe_gate_nand (
    input  A,
    input  B,
    output Y
);
  NAND2x1_ASAP7_75t_R u_cell (
      .A(A),
      .B(B),
      .Y(Y)
  );
endmodule

(* techmap_celltype = "$_OR_" *)
module hdfe_gate_or (
    input  A,
    input  B,
    output Y
);
  OR2x2_ASAP7_75t_R u_cell (
      .A(A),
      .B(B),
      .Y(Y)
  );
endmodule

(* techmap_celltype = "$_NOR_" *)
module hdfe_gate_nor (
    input  A,
    input  B,
    output Y
);
  NOR2x1_ASAP7_75t_R u_cell (
      .A(A),
      .B(B),
      .Y(Y)
  );
endmodule

(* techmap_celltype = "$_XOR_" *)
module hdfe_gate_xor (
    input  A,
    input  B,
    output Y
);
  XOR2x1_ASAP7_75t_R u_cell (
      .A(A),
      .B(B),
      .Y(Y)
  );
endmodule

(* techmap_celltype = "$_XNOR_" *)
module hdfe_gate_xnor (
    input  A,
    input  B,
    output Y
);
  XNOR2x1_ASAP7_75t_R u_cell (
      .A(A),
      .B(B),
      .Y(Y)
  );
endmodule

(* techmap_celltype = "$_ANDNOT_" *)
module hdfe_gate_andnot (
    input  A,
    input  B,
    output Y
);
  wire b_n;
  INVx1_ASAP7_75t_R u_inv (
      .A(B),
      .Y(b_n)
  );
  AND2x2_ASAP7_75t_R u_cell (
      .A(A),
      .B(b_n),
      .Y(Y)
  );
endmodule

(* techmap_celltype = "$_ORNOT_" *)
module hdfe_gate_ornot (
    input  A,
    input  B,
    output Y
);
  wire b_n;
  INVx1_ASAP7_75t_R u_inv (
      .A(B),
      .Y(b_n)
  );
  OR2x2_ASAP7_75t_R u_cell (
      .A(A),
      .B(b_n),
      .Y(Y)
  );
endmodule

(* techmap_celltype = "$_MUX_" *)
module hdfe_gate_mux (
    input  A,
    input  B,
    input  S,
    output Y
);
  wire s_n;
  \$_NOT_ u_inv (
      .A(S),
      .Y(s_n)
  );
  AO22x1_ASAP7_75t_R u_cell (
      .A1(A),
      .A2(s_n),
      .B1(B),
      .B2(S),
      .Y (Y)
  );
endmodule

(* techmap_celltype = "$_NMUX_" *)
module hdfe_gate_nmux (
    input  A,
    input  B,
    input  S,
    output Y
);
  wire s_n;
  \$_NOT_ u_inv (
      .A(S),
      .Y(s_n)
  );
  AOI22x1_ASAP7_75t_R u_cell (
      .A1(A),
      .A2(s_n),
      .B1(B),
      .B2(S),
      .Y (Y)
  );
endmodule

(* techmap_celltype = "$_AOI3_" *)
module hdfe_gate_aoi3 (
    input  A,
    input  B,
    input  C,
    output Y
);
  AOI21x1_ASAP7_75t_R u_cell (
      .A1(A),
      .A2(B),
      .B (C),
      .Y (Y)
  );
endmodule

(* techmap_celltype = "$_OAI3_" *)
module hdfe_gate_oai3 (
    input  A,
    input  B,
    input  C,
    output Y
);
  OAI21x1_ASAP7_75t_R u_cell (
      .A1(A),
      .A2(B),
      .B (C),
      .Y (Y)
  );
endmodule

(* techmap_celltype = "$_AOI4_" *)
module hdfe_gate_aoi4 (
    input  A,
    input  B,
    input  C,
    input  D,
    output Y
);
  AOI22x1_ASAP7_75t_R u_cell (
      .A1(A),
      .A2(B),
      .B1(C),
      .B2(D),
      .Y (Y)
  );
endmodule

(* techmap_celltype = "$_OAI4_" *)
module hdfe_gate_oai4 (
    input  A,
    input  B,
    input  C,
    input  D,
    output Y
);
  OAI22x1_ASAP7_75t_R u_cell (
      .A1(A),
      .A2(B),
      .B1(C),
      .B2(D),
      .Y (Y)
  );
endmodule
