// Update queue of the plain-write kind at the proof size, or at a smaller depth
module sq_formal_updq_plain_dut
  import sq_pkg::*;
  import sq_formal_pkg::*;
#(
    parameter int unsigned Depth = UpdqCfg.UpdQueueDepth,
    localparam int unsigned CountBits = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                    push_valid_i,
    input  logic                    push_bank_i,
    input  logic [ UpdqRowBits-1:0] push_row_i,
    input  logic [UpdqDataBits-1:0] push_data_i,
    output logic                    push_drop_o,

    input  logic pred_valid_i,
    input  logic pred_bank_i,
    output logic aged_o,

    output logic [1:0]                   issue_valid_o,
    output logic [1:0]                   issue_write_o,
    output logic [1:0][ UpdqRowBits-1:0] issue_row_o,
    output logic [1:0][UpdqDataBits-1:0] issue_data_o,

    output logic [1:0]                   rmw_valid_o,
    output logic [1:0][UpdqDataBits-1:0] rmw_data_o,
    input  logic [1:0][UpdqDataBits-1:0] rmw_wdata_i,

    output logic [CountBits-1:0] count_o,

    output logic                   sweep_o,
    output logic [UpdqRowBits-1:0] sweep_row_o
);

  function automatic sq_cfg_t depth_cfg();
    sq_cfg_t cfg;
    cfg = UpdqCfg;
    cfg.UpdQueueDepth = Depth;
    return cfg;
  endfunction

  localparam sq_cfg_t Cfg = depth_cfg();

  sq_pred_updq #(
      .Cfg     (Cfg),
      .RowBits (UpdqRowBits),
      .DataBits(UpdqDataBits),
      .Rmw     (1'b0)
  ) u_updq (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_valid_i (push_valid_i),
      .push_bank_i  (push_bank_i),
      .push_row_i   (push_row_i),
      .push_data_i  (push_data_i),
      .push_drop_o  (push_drop_o),
      .pred_valid_i (pred_valid_i),
      .pred_bank_i  (pred_bank_i),
      .aged_o       (aged_o),
      .issue_valid_o(issue_valid_o),
      .issue_write_o(issue_write_o),
      .issue_row_o  (issue_row_o),
      .issue_data_o (issue_data_o),
      .rmw_valid_o  (rmw_valid_o),
      .rmw_data_o   (rmw_data_o),
      .rmw_wdata_i  (rmw_wdata_i),
      .count_o      (count_o),
      .sweep_o      (sweep_o),
      .sweep_row_o  (sweep_row_o)
  );

endmodule
