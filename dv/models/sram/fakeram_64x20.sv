// Simulation model of the ASAP7 macro fakeram_64x20
module fakeram_64x20 (
    output logic [19:0] rd_out,
    input  logic [5:0] addr_in,
    input  logic we_in,
    input  logic [19:0] wd_in,
    input  logic clk,
    input  logic ce_in
);

  sq_sram_model #(
      .Words(64),
      .Bits (20)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule
