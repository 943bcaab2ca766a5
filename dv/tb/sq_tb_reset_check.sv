// Reset state at the ports: every handshake output is low in reset and known after it, and every
// payload offered with a valid is known. A netlist runs from X, so there the caller also asks for
// an unknown output before the first reset, which shows that the run did start from X.
module sq_tb_reset_check
  import sq_pkg::*;
  import sq_tb_pkg::*;
#(
    parameter int unsigned DecodeWidth  = 8,
    parameter int unsigned WindowCycles = 16
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [DecodeWidth-1:0] uop_valid_i,
    input sq_uop_t [DecodeWidth-1:0] uop_i,
    input logic tlb_req_valid_i,
    input sq_tlb_req_t tlb_req_i,
    input logic axi_ar_valid_i,
    input sq_axi_ar_t axi_ar_i,
    input logic axi_r_ready_i,
    input logic reg_rsp_valid_i,
    input sq_reg_rsp_t reg_rsp_i
);

  localparam int unsigned Handshakes = DecodeWidth + 4;

  logic [Handshakes-1:0] handshake;
  string handshake_name[Handshakes];
  bit armed;
  bit unknown_at_start;
  longint unsigned reset_cycles;
  longint unsigned run_cycles;
  longint unsigned payloads_checked;

  assign handshake = {reg_rsp_valid_i, axi_r_ready_i, axi_ar_valid_i, tlb_req_valid_i, uop_valid_i};

  function automatic string names_of(logic [Handshakes-1:0] mask);
    string list = "";
    for (int unsigned i = 0; i < Handshakes; i++) begin
      if (mask[i]) list = {list, (list.len() == 0) ? "" : ", ", handshake_name[i]};
    end
    return list;
  endfunction

  function automatic logic [Handshakes-1:0] unknown_bits(logic [Handshakes-1:0] value);
    logic [Handshakes-1:0] mask;
    for (int unsigned i = 0; i < Handshakes; i++) mask[i] = $isunknown(value[i]);
    return mask;
  endfunction

  function automatic logic [Handshakes-1:0] not_low_bits(logic [Handshakes-1:0] value);
    logic [Handshakes-1:0] mask;
    for (int unsigned i = 0; i < Handshakes; i++) mask[i] = value[i] !== 1'b0;
    return mask;
  endfunction

  // Output names
  initial begin
    for (int unsigned lane = 0; lane < DecodeWidth; lane++) begin
      handshake_name[lane] = $sformatf("uop_valid_o[%0d]", lane);
    end
    handshake_name[DecodeWidth]   = "tlb_req_valid_o";
    handshake_name[DecodeWidth+1] = "axi_ar_valid_o";
    handshake_name[DecodeWidth+2] = "axi_r_ready_o";
    handshake_name[DecodeWidth+3] = "reg_rsp_valid_o";
  end

  // State before the first reset
  initial begin
    armed = 1'b0;
    reset_cycles = 0;
    run_cycles = 0;
    payloads_checked = 0;
    #0;
    unknown_at_start = |unknown_bits(handshake);
    wait (rst_ni === 1'b0);
    armed = 1'b1;
  end

  // Low in reset, known after it, and a known payload with every valid
  always @(posedge clk_i) begin
    if (armed) begin
      if (rst_ni === 1'b0) begin
        reset_cycles++;
        if (handshake !== '0) begin
          sq_tb_error($sformatf("in reset, not low: %s", names_of(not_low_bits(handshake))));
        end
      end else if (rst_ni === 1'b1) begin
        run_cycles++;
        if ($isunknown(handshake)) begin
          sq_tb_error($sformatf("unknown after reset: %s", names_of(unknown_bits(handshake))));
        end
        for (int unsigned lane = 0; lane < DecodeWidth; lane++) begin
          if (uop_valid_i[lane] === 1'b1) begin
            payloads_checked++;
            if ($isunknown(uop_i[lane])) begin
              sq_tb_error($sformatf("uop_o[%0d] unknown with its lane valid: %h", lane, uop_i[lane]
                          ));
            end
          end
        end
        if (tlb_req_valid_i === 1'b1) begin
          payloads_checked++;
          if ($isunknown(tlb_req_i)) sq_tb_error($sformatf("tlb_req_o unknown: %h", tlb_req_i));
        end
        if (axi_ar_valid_i === 1'b1) begin
          payloads_checked++;
          if ($isunknown(axi_ar_i)) sq_tb_error($sformatf("axi_ar_o unknown: %h", axi_ar_i));
        end
        if (reg_rsp_valid_i === 1'b1) begin
          payloads_checked++;
          if ($isunknown(reg_rsp_i)) sq_tb_error($sformatf("reg_rsp_o unknown: %h", reg_rsp_i));
        end
      end else begin
        sq_tb_error("rst_ni unknown after the first reset");
      end
    end
  end

  // Called at the end of the run; the check fails when it saw too little to decide
  function automatic void finish(bit unknown_start);
    string start = unknown_at_start ? "unknown" : "known";
    $display("SQ-TB: reset check of %0d outputs: %0d cycles in reset, %0d after, %0d %s, %s %s",
             Handshakes, reset_cycles, run_cycles, payloads_checked, "payloads with a valid",
             start, "before the first reset");
    $display("SQ-TB: reset check outputs: %s", names_of('1));
    if (reset_cycles == 0) sq_tb_error("reset check: no clock edge seen in reset");
    if (run_cycles < WindowCycles) begin
      sq_tb_error($sformatf(
                  "reset check: %0d cycles after reset, fewer than %0d", run_cycles, WindowCycles));
    end
    if (unknown_start && !unknown_at_start) begin
      sq_tb_error("reset check: every output was known before the first reset");
    end
  endfunction

endmodule
