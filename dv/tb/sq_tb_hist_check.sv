// History restored after every back-end redirect, against the committed stream. Bound to sq_hist.
// The design is sampled at the falling edge, after the back-end model has handed over what the
// rising edge sampled.
module sq_tb_hist_check
  import sq_pkg::*;
  import sq_tb_pkg::*;
#(
    parameter sq_cfg_t Cfg = SqLargeCfg
) (
    input logic          clk_i,
    input logic          rst_ni,
    input sq_hist_cp_t   cur_o,
    input logic          restore_i,
    input sq_hist_cp_t   restore_cp_i,
    input sq_hist_bits_t restore_bits_i
);

  initial sq_tb_pred_pkg::hist_present = 1;

  // The restore cycle follows the cycle in which the back-end redirect was sampled
  always @(negedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sq_tb_pred_pkg::restore_due.delete();
    end else if (sq_tb_pred_pkg::restore_due.size() > 0) begin
      automatic int position = sq_tb_pred_pkg::restore_due.pop_front();
      automatic sq_hist_cp_t expected;
      if (!restore_i) begin
        sq_tb_error("history not restored in the cycle after a back-end redirect");
      end else if (position >= 0) begin
        expected = sq_tb_pred_pkg::hist_expect(Cfg, position);
        if (cur_o !== expected) begin
          sq_tb_error($sformatf(
                      "history restored after %0d committed instructions differs:%s",
                      position,
                      sq_tb_pred_pkg::hist_diff(
                          Cfg, cur_o, expected
                      )
                      ));
        end
        if (knobs.verbose != 0) begin
          $display("SQ-TB: history restored after %0d committed instructions, ptr %0d", position,
                   cur_o.ptr);
        end
        sq_tb_pred_pkg::restores_checked++;
      end
    end
  end

endmodule
