// Update queue at a proof depth, with the owner's read rule and the proof's reset
module sq_formal_updq_env
  import sq_pkg::*;
  import sq_formal_pkg::*;
#(
    parameter bit Rmw = 1'b1,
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
    input  logic pred_kill_i,
    input  logic pred_bank_i,
    output logic aged_o,

    output logic [1:0]                   issue_valid_o,
    output logic [1:0]                   issue_write_o,
    output logic [1:0][ UpdqRowBits-1:0] issue_row_o,
    output logic [1:0][UpdqDataBits-1:0] issue_data_o,

    output logic [1:0]                   rmw_valid_o,
    output logic [1:0][UpdqDataBits-1:0] rmw_data_o,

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

  // Queue of either kind; the capture goes back as the write data, so a marked update keeps its
  // mark through a read-modify-write. pred_valid_i is the read made, and pred_kill_i adds a
  // request that the late kill takes back.
  sq_pred_updq #(
      .Cfg     (Cfg),
      .RowBits (UpdqRowBits),
      .DataBits(UpdqDataBits),
      .Rmw     (Rmw)
  ) u_updq (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_valid_i (push_valid_i),
      .push_bank_i  (push_bank_i),
      .push_row_i   (push_row_i),
      .push_data_i  (push_data_i),
      .push_drop_o  (push_drop_o),
      .push_drop_kill_o(),
      .pred_valid_i (pred_valid_i || pred_kill_i),
      .pred_kill_i  (pred_kill_i && !pred_valid_i),
      .pred_bank_i  (pred_bank_i),
      .aged_o       (aged_o),
      .issue_valid_o(issue_valid_o),
      .issue_valid_kill_o(),
      .issue_write_o(issue_write_o),
      .issue_row_o  (issue_row_o),
      .issue_data_o (issue_data_o),
      .rmw_valid_o  (rmw_valid_o),
      .rmw_data_o   (rmw_data_o),
      .rmw_wdata_i  (rmw_data_o),
      .count_o      (count_o),
      .sweep_o      (sweep_o),
      .sweep_row_o  (sweep_row_o)
  );

  // Proof reset
`ifdef FORMAL
  logic formal_start_q = 1'b1;

  always_ff @(posedge clk_i) formal_start_q <= 1'b0;

  always_comb begin
    assume (rst_ni == !formal_start_q);
  end
`endif

  // The owner makes a prediction read while an update is aged only in the cycle after a redirect
  // and in the second cycle after a back-end redirect, and a redirect cycle makes no read
  logic pred_q;
  logic pred_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pred_q <= 1'b0;
      pred_prev_q <= 1'b0;
    end else begin
      pred_q <= pred_valid_i;
      pred_prev_q <= pred_q;
    end
  end

  m_read_when_aged_after_idle :
  assume property (@(posedge clk_i) !rst_ni || !(pred_valid_i && aged_o && pred_q && pred_prev_q));

endmodule
