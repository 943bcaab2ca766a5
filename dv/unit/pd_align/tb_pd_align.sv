// Pre-decode and aligner testbench: exhaustive RVC expansion, then both builds at random
module tb;
  import sq_pkg::*;
  import tb_pd_align_pkg::*;

  // Exhaustive expansion check against the table model
  logic [15:0] rvc_in;
  logic [31:0] rvc_bits;
  logic rvc_illegal;
  logic rvc_done;
  int rvc_errors;

  sq_rvc_expand u_rvc_expand (
      .insn_i   (rvc_in),
      .insn_o   (rvc_bits),
      .illegal_o(rvc_illegal)
  );

  initial begin
    logic [31:0] want_bits;
    logic want_illegal;
    int unsigned legal;
    int unsigned reserved;
    rvc_done = 1'b0;
    rvc_errors = 0;
    legal = 0;
    reserved = 0;
    for (int unsigned code = 0; code < 65536; code++) begin
      if (code[1:0] == 2'b11) continue;
      rvc_in = 16'(code);
      #1;
      rvc_model(rvc_in, want_bits, want_illegal);
      if (want_illegal) reserved++;
      else legal++;
      if (rvc_illegal !== want_illegal || rvc_bits !== want_bits) begin
        rvc_errors++;
        if (rvc_errors < 20) begin
          $error("rvc %h: got %h illegal %0b, expected %h illegal %0b", rvc_in, rvc_bits,
                 rvc_illegal, want_bits, want_illegal);
        end
      end
    end
    $display("[rvc] %0d expansions, %0d reserved, %0d mismatches", legal, reserved, rvc_errors);
    rvc_done = 1'b1;
  end

  // Random block streams on both builds
  logic large_done;
  logic small_done;

  tb_pd_align_env #(
      .Cfg(SqLargeCfg),
      .Name("large"),
      .SeedDefault(64'd1)
  ) u_large (
      .done_o(large_done)
  );

  tb_pd_align_env #(
      .Cfg(SqSmallCfg),
      .Name("small"),
      .SeedDefault(64'd2)
  ) u_small (
      .done_o(small_done)
  );

  initial begin
    wait (rvc_done && large_done && small_done);
    if (rvc_errors != 0 || u_large.errors != 0 || u_small.errors != 0) begin
      $fatal(1, "pd_align: FAILED");
    end
    $display("pd_align: 3 passed, 0 failed");
    $finish;
  end

endmodule
