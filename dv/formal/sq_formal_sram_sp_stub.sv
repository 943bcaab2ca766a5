// Ports of the RAM wrapper, read as a black box so that a proof sees any read data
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
endmodule
