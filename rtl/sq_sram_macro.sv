// One ASAP7 fakeram macro, chosen by its index in the wrapper's catalogue
module sq_sram_macro #(
    parameter int unsigned Macro = 0,
    parameter int unsigned Words = 128,
    parameter int unsigned Bits = 64,
    localparam int unsigned AddrBits = $clog2(Words)
) (
    input  logic                clk_i,
    input  logic                ce_i,
    input  logic                we_i,
    input  logic [AddrBits-1:0] addr_i,
    input  logic [    Bits-1:0] wdata_i,
    output logic [    Bits-1:0] rdata_o
);
  if (Macro == 0) begin : g_fakeram7_128x64
    fakeram7_128x64 u_macro (
        .rd_out (rdata_o),
        .addr_in(addr_i),
        .we_in  (we_i),
        .wd_in  (wdata_i),
        .clk    (clk_i),
        .ce_in  (ce_i)
    );
  end else if (Macro == 1) begin : g_fakeram7_2048x39
    fakeram7_2048x39 u_macro (
        .rd_out (rdata_o),
        .addr_in(addr_i),
        .we_in  (we_i),
        .wd_in  (wdata_i),
        .clk    (clk_i),
        .ce_in  (ce_i)
    );
  end else if (Macro == 2) begin : g_fakeram7_256x256
    fakeram7_256x256 u_macro (
        .rd_out (rdata_o),
        .addr_in(addr_i),
        .we_in  (we_i),
        .wd_in  (wdata_i),
        .clk    (clk_i),
        .ce_in  (ce_i)
    );
  end else if (Macro == 3) begin : g_fakeram7_256x32
    fakeram7_256x32 u_macro (
        .rd_out (rdata_o),
        .addr_in(addr_i),
        .we_in  (we_i),
        .wd_in  (wdata_i),
        .clk    (clk_i),
        .ce_in  (ce_i)
    );
  end else if (Macro == 4) begin : g_fakeram7_256x34
    fakeram7_256x34 u_macro (
        .rd_out (rdata_o),
        .addr_in(addr_i),
        .we_in  (we_i),
        .wd_in  (wdata_i),
        .clk    (clk_i),
        .ce_in  (ce_i)
    );
  end else if (Macro == 5) begin : g_fakeram7_64x21
    fakeram7_64x21 u_macro (
        .rd_out (rdata_o),
        .addr_in(addr_i),
        .we_in  (we_i),
        .wd_in  (wdata_i),
        .clk    (clk_i),
        .ce_in  (ce_i)
    );
  end else if (Macro == 6) begin : g_fakeram7_64x25
    fakeram7_64x25 u_macro (
        .rd_out (rdata_o),
        .addr_in(addr_i),
        .we_in  (we_i),
        .wd_in  (wdata_i),
        .clk    (clk_i),
        .ce_in  (ce_i)
    );
  end else if (Macro == 7) begin : g_fakeram7_64x256
    fakeram7_64x256 u_macro (
        .rd_out (rdata_o),
        .addr_in(addr_i),
        .we_in  (we_i),
        .wd_in  (wdata_i),
        .clk    (clk_i),
        .ce_in  (ce_i)
    );
  end else if (Macro == 8) begin : g_fakeram7_64x28
    fakeram7_64x28 u_macro (
        .rd_out (rdata_o),
        .addr_in(addr_i),
        .we_in  (we_i),
        .wd_in  (wdata_i),
        .clk    (clk_i),
        .ce_in  (ce_i)
    );
  end else if (Macro == 9) begin : g_fakeram_256x128
    fakeram_256x128 u_macro (
        .rd_out (rdata_o),
        .addr_in(addr_i),
        .we_in  (we_i),
        .wd_in  (wdata_i),
        .clk    (clk_i),
        .ce_in  (ce_i)
    );
  end else if (Macro == 10) begin : g_fakeram_256x64
    fakeram_256x64 u_macro (
        .rd_out (rdata_o),
        .addr_in(addr_i),
        .we_in  (we_i),
        .wd_in  (wdata_i),
        .clk    (clk_i),
        .ce_in  (ce_i)
    );
  end else if (Macro == 11) begin : g_fakeram_32x46
    fakeram_32x46 u_macro (
        .rd_out (rdata_o),
        .addr_in(addr_i),
        .we_in  (we_i),
        .wd_in  (wdata_i),
        .clk    (clk_i),
        .ce_in  (ce_i)
    );
  end else if (Macro == 12) begin : g_fakeram_512x8
    fakeram_512x8 u_macro (
        .rd_out (rdata_o),
        .addr_in(addr_i),
        .we_in  (we_i),
        .wd_in  (wdata_i),
        .clk    (clk_i),
        .ce_in  (ce_i)
    );
  end else if (Macro == 13) begin : g_fakeram_64x20
    fakeram_64x20 u_macro (
        .rd_out (rdata_o),
        .addr_in(addr_i),
        .we_in  (we_i),
        .wd_in  (wdata_i),
        .clk    (clk_i),
        .ce_in  (ce_i)
    );
  end else if (Macro == 14) begin : g_fakeram_64x22
    fakeram_64x22 u_macro (
        .rd_out (rdata_o),
        .addr_in(addr_i),
        .we_in  (we_i),
        .wd_in  (wdata_i),
        .clk    (clk_i),
        .ce_in  (ce_i)
    );
  end else begin : g_unknown
    $error("sq_sram_macro: no macro with index %0d", Macro);
  end

endmodule
