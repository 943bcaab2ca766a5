// Behavioural model behind every fakeram macro used in simulation.
// Read data is driven unknown after a cycle without a read, and after a write, as the macros' own
// views allow, so that logic which holds SRAM data for longer than one cycle is caught.
module sq_sram_model #(
    parameter int unsigned Words = 64,
    parameter int unsigned Bits = 32,
    localparam int unsigned AddrBits = $clog2(Words)
) (
    input  logic                clk,
    input  logic                ce_in,
    input  logic                we_in,
    input  logic [AddrBits-1:0] addr_in,
    input  logic [    Bits-1:0] wd_in,
    output logic [    Bits-1:0] rd_out
);

  logic [Bits-1:0] mem[Words];

  always_ff @(posedge clk) begin
    if (ce_in && we_in) mem[addr_in] <= wd_in;
    if (ce_in && !we_in) rd_out <= mem[addr_in];
    else rd_out <= 'x;
  end

  a_addr_known: assert property (@(posedge clk) ce_in |-> !$isunknown({we_in, addr_in}))
  else $error("%m: unknown address or write enable with chip enable");

endmodule
