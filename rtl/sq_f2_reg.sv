// F1 to F2 pipeline register.
// It holds the block and packet that F1 selected, so that the SRAM read, tag compare and way
// select of F1 stay apart from pre-decode and the redirect arbiter. A block that a redirect kills
// is dropped here, on the way in or while it waits.
module sq_f2_reg
  import sq_pkg::*;
#(
    parameter sq_cfg_t Cfg = SqLargeCfg,
    localparam int unsigned FetchBits = Cfg.FetchBytes * 8
) (
    input logic clk_i,
    input logic rst_ni,

    // From F1
    input  logic                            in_valid_i,
    input  sq_fetch_block_t                 in_block_i,
    input  logic            [FetchBits-1:0] in_data_i,
    input  sq_exc_e                         in_exc_i,
    output logic                            in_ready_o,

    // Redirect broadcast and FTQ order
    input sq_redirect_t redirect_i,
    input sq_ftq_idx_t  ftq_head_i,

    // To pre-decode
    output logic                            out_valid_o,
    output sq_fetch_block_t                 out_block_o,
    output logic            [FetchBits-1:0] out_data_o,
    output sq_exc_e                         out_exc_o,
    input  logic                            out_ready_i
);

  logic live_q;
  logic valid_q;
  sq_fetch_block_t block_q;
  logic [FetchBits-1:0] data_q;
  sq_exc_e exc_q;
  logic take;
  logic in_killed;
  logic held_killed;

  // Younger than the named block, or the named block itself on an override
  function automatic logic killed_by(input sq_ftq_idx_t idx);
    sq_ftq_idx_t age;
    sq_ftq_idx_t redirect_age;
    age = sq_ftq_age(idx, ftq_head_i, Cfg.FtqEntries);
    redirect_age = sq_ftq_age(redirect_i.ftq_idx, ftq_head_i, Cfg.FtqEntries);
    return redirect_i.valid && ((age > redirect_age) ||
                                (redirect_i.src == SqSrcOverride && age == redirect_age));
  endfunction

  assign in_ready_o = live_q && (!valid_q || out_ready_i);
  assign take = in_valid_i && in_ready_o;
  assign in_killed = killed_by(in_block_i.ftq_idx);
  assign held_killed = killed_by(block_q.ftq_idx);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q  <= 1'b0;
      valid_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
      if (take) valid_q <= !in_killed;
      else if (out_ready_i || held_killed) valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      block_q <= in_block_i;
      data_q  <= in_data_i;
      exc_q   <= in_exc_i;
    end
  end

  assign out_valid_o = valid_q;
  assign out_block_o = block_q;
  assign out_data_o  = data_q;
  assign out_exc_o   = exc_q;

  // Only the kill fields of a redirect matter here
  logic unused_redirect;
  assign unused_redirect = ^{redirect_i.kind, redirect_i.offset, redirect_i.taken,
                             redirect_i.target};

  a_handshake_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({valid_q, in_ready_o}))
  else $error("sq_f2_reg: unknown handshake");

  a_hold_while_stalled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q && !out_ready_i && !held_killed |=> valid_q && $stable(
      block_q
  ))
  else $error("sq_f2_reg: block lost or changed while stalled");

  a_no_ready_in_reset :
  assert property (@(posedge clk_i) !live_q |-> !in_ready_o)
  else $error("sq_f2_reg: ready before reset ended");

endmodule
