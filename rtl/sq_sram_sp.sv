// Single-port SRAM wrapper.
// We tile every array onto the ASAP7 fakeram macro that gives the least macro area for its
// depth and width, unless the caller asks for flops. Read data appears in the cycle after a read
// and is only valid then, because the macros drive unknown data after a cycle without a read.
// A write returns no data. There is no write mask.
module sq_sram_sp #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 32,
    parameter bit Flops = 1'b0,
    localparam int unsigned AddrBits = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                clk_i,
    input  logic                req_i,
    input  logic                we_i,
    input  logic [AddrBits-1:0] addr_i,
    input  logic [   Width-1:0] wdata_i,
    output logic [   Width-1:0] rdata_o
);

  // Macro catalogue: words, bits, area in square nanometres / 100
  localparam int unsigned MacroCount = 15;
  localparam int unsigned MacroWords[MacroCount] = '{
      128,
      2048,
      256,
      256,
      256,
      64,
      64,
      64,
      64,
      256,
      256,
      32,
      512,
      64,
      64
  };
  localparam int unsigned MacroBits[MacroCount] = '{
      64,
      39,
      256,
      32,
      34,
      21,
      25,
      256,
      28,
      128,
      64,
      46,
      8,
      20,
      22
  };
  localparam int unsigned MacroArea[MacroCount] = '{
      3612,
      33870,
      27930,
      3511,
      3751,
      617,
      787,
      15561,
      878,
      14045,
      7022,
      681,
      1756,
      596,
      660
  };

  function automatic int unsigned pick_macro(input int unsigned depth, input int unsigned width);
    int unsigned best;
    longint unsigned best_cost;
    longint unsigned cost;
    best = 0;
    best_cost = 64'hFFFF_FFFF_FFFF_FFFF;
    for (int unsigned m = 0; m < MacroCount; m++) begin
      cost = longint'(unsigned'((depth + MacroWords[m] - 1) / MacroWords[m])) *
          longint'(unsigned'((width + MacroBits[m] - 1) / MacroBits[m])) *
          longint'(unsigned'(MacroArea[m]));
      if (cost < best_cost) begin
        best_cost = cost;
        best = m;
      end
    end
    return best;
  endfunction

  localparam int unsigned Macro = pick_macro(Depth, Width);
  localparam int unsigned TileWords = MacroWords[Macro];
  localparam int unsigned TileBits = MacroBits[Macro];
  localparam int unsigned Rows = (Depth + TileWords - 1) / TileWords;
  localparam int unsigned Cols = (Width + TileBits - 1) / TileBits;
  localparam int unsigned TileAddrBits = $clog2(TileWords);
  localparam int unsigned RowBits = (Rows > 1) ? $clog2(Rows) : 1;

  if (Flops) begin : g_flops

    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) mem_q[addr_i] <= wdata_i;
      if (req_i && !we_i) rdata_q <= mem_q[addr_i];
    end

    assign rdata_o = rdata_q;

  end else begin : g_macros

    logic [RowBits-1:0] row_sel;
    logic [TileAddrBits-1:0] tile_addr;
    logic [Cols*TileBits-1:0] wdata_wide;
    logic [Rows-1:0][Cols*TileBits-1:0] rdata_rows;

    if (Rows > 1) begin : g_row_sel
      assign row_sel = RowBits'(addr_i >> TileAddrBits);
    end else begin : g_one_row
      assign row_sel = '0;
    end

    assign tile_addr  = TileAddrBits'(addr_i);
    assign wdata_wide = (Cols * TileBits)'(wdata_i);

    for (genvar row = 0; row < Rows; row++) begin : g_row
      for (genvar col = 0; col < Cols; col++) begin : g_col
        logic ce;
        logic [TileBits-1:0] tile_rdata;
        assign ce = req_i && (row_sel == RowBits'(row));
        sq_sram_macro #(
            .Macro(Macro),
            .Words(TileWords),
            .Bits (TileBits)
        ) u_macro (
            .clk_i  (clk_i),
            .ce_i   (ce),
            .we_i   (we_i),
            .addr_i (tile_addr),
            .wdata_i(wdata_wide[col*TileBits+:TileBits]),
            .rdata_o(tile_rdata)
        );
        assign rdata_rows[row][col*TileBits+:TileBits] = tile_rdata;
      end
    end

    if (Rows > 1) begin : g_row_mux
      logic [RowBits-1:0] row_sel_q;
      always_ff @(posedge clk_i) begin
        if (req_i) row_sel_q <= row_sel;
      end
      assign rdata_o = Width'(rdata_rows[row_sel_q]);
    end else begin : g_row_single
      assign rdata_o = Width'(rdata_rows[0]);
    end

  end

endmodule
