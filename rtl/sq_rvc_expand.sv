// RV64C expansion of one compressed instruction to its standard 32-bit form
module sq_rvc_expand
  import sq_pkg::*;
(
    input  logic [15:0] insn_i,
    output logic [31:0] insn_o,
    output logic        illegal_o
);

  localparam logic [6:0] OpLoad = 7'b0000011;
  localparam logic [6:0] OpLoadFp = 7'b0000111;
  localparam logic [6:0] OpImm = 7'b0010011;
  localparam logic [6:0] OpImm32 = 7'b0011011;
  localparam logic [6:0] OpStore = 7'b0100011;
  localparam logic [6:0] OpStoreFp = 7'b0100111;
  localparam logic [6:0] OpReg = 7'b0110011;
  localparam logic [6:0] OpReg32 = 7'b0111011;
  localparam logic [6:0] OpLui = 7'b0110111;
  localparam logic [6:0] OpBranch = 7'b1100011;
  localparam logic [6:0] OpJalr = 7'b1100111;
  localparam logic [6:0] OpJal = 7'b1101111;
  localparam logic [31:0] Ebreak = 32'h0010_0073;
  localparam logic [4:0] RegZero = 5'd0;
  localparam logic [4:0] RegRa = 5'd1;
  localparam logic [4:0] RegSp = 5'd2;

  // Encoders
  function automatic logic [31:0] enc_i(input logic [11:0] imm, input logic [4:0] rs1,
                                        input logic [2:0] funct3, input logic [4:0] rd,
                                        input logic [6:0] opcode);
    return {imm, rs1, funct3, rd, opcode};
  endfunction

  function automatic logic [31:0] enc_s(input logic [11:0] imm, input logic [4:0] rs2,
                                        input logic [4:0] rs1, input logic [2:0] funct3,
                                        input logic [6:0] opcode);
    return {imm[11:5], rs2, rs1, funct3, imm[4:0], opcode};
  endfunction

  function automatic logic [31:0] enc_r(input logic [6:0] funct7, input logic [4:0] rs2,
                                        input logic [4:0] rs1, input logic [2:0] funct3,
                                        input logic [4:0] rd, input logic [6:0] opcode);
    return {funct7, rs2, rs1, funct3, rd, opcode};
  endfunction

  function automatic logic [31:0] enc_b(input logic [12:1] imm, input logic [4:0] rs1,
                                        input logic [2:0] funct3);
    return {imm[12], imm[10:5], RegZero, rs1, funct3, imm[4:1], imm[11], OpBranch};
  endfunction

  function automatic logic [31:0] enc_j(input logic [20:1] imm);
    return {imm[20], imm[10:1], imm[11], imm[19:12], RegZero, OpJal};
  endfunction

  // Register fields
  logic [4:0] rd_full;
  logic [4:0] rs2_full;
  logic [4:0] rd_prime;
  logic [4:0] rs1_prime;

  assign rd_full   = insn_i[11:7];
  assign rs2_full  = insn_i[6:2];
  assign rd_prime  = {2'b01, insn_i[4:2]};
  assign rs1_prime = {2'b01, insn_i[9:7]};

  // Immediates, placed as the 32-bit formats want them
  logic [11:0] imm_ci;
  logic [ 5:0] shamt;
  logic [11:0] uimm_ciw;
  logic [11:0] uimm_word;
  logic [11:0] uimm_double;
  logic [11:0] uimm_lwsp;
  logic [11:0] uimm_ldsp;
  logic [11:0] uimm_swsp;
  logic [11:0] uimm_sdsp;
  logic [11:0] imm_addi16sp;
  logic [19:0] imm_lui;
  logic [20:1] imm_cj;
  logic [12:1] imm_cb;

  assign imm_ci = {{7{insn_i[12]}}, insn_i[6:2]};
  assign shamt = {insn_i[12], insn_i[6:2]};
  assign uimm_ciw = {2'b00, insn_i[10:7], insn_i[12:11], insn_i[5], insn_i[6], 2'b00};
  assign uimm_word = {5'b0, insn_i[5], insn_i[12:10], insn_i[6], 2'b00};
  assign uimm_double = {4'b0, insn_i[6:5], insn_i[12:10], 3'b000};
  assign uimm_lwsp = {4'b0, insn_i[3:2], insn_i[12], insn_i[6:4], 2'b00};
  assign uimm_ldsp = {3'b0, insn_i[4:2], insn_i[12], insn_i[6:5], 3'b000};
  assign uimm_swsp = {4'b0, insn_i[8:7], insn_i[12:9], 2'b00};
  assign uimm_sdsp = {3'b0, insn_i[9:7], insn_i[12:10], 3'b000};
  assign imm_addi16sp = {{3{insn_i[12]}}, insn_i[4:3], insn_i[5], insn_i[2], insn_i[6], 4'b0000};
  assign imm_lui = {{15{insn_i[12]}}, insn_i[6:2]};
  assign imm_cj = {
    {10{insn_i[12]}},
    insn_i[8],
    insn_i[10:9],
    insn_i[6],
    insn_i[7],
    insn_i[2],
    insn_i[11],
    insn_i[5:3]
  };
  assign imm_cb = {{5{insn_i[12]}}, insn_i[6:5], insn_i[2], insn_i[11:10], insn_i[4:3]};

  // Expansion table
  always_comb begin
    insn_o = {16'b0, insn_i};
    illegal_o = 1'b0;

    unique case (insn_i[1:0])
      2'b00: begin
        unique case (insn_i[15:13])
          3'b000: begin
            if (uimm_ciw == '0) illegal_o = 1'b1;
            else insn_o = enc_i(uimm_ciw, RegSp, 3'b000, rd_prime, OpImm);
          end
          3'b001:  insn_o = enc_i(uimm_double, rs1_prime, 3'b011, rd_prime, OpLoadFp);
          3'b010:  insn_o = enc_i(uimm_word, rs1_prime, 3'b010, rd_prime, OpLoad);
          3'b011:  insn_o = enc_i(uimm_double, rs1_prime, 3'b011, rd_prime, OpLoad);
          3'b101:  insn_o = enc_s(uimm_double, rd_prime, rs1_prime, 3'b011, OpStoreFp);
          3'b110:  insn_o = enc_s(uimm_word, rd_prime, rs1_prime, 3'b010, OpStore);
          3'b111:  insn_o = enc_s(uimm_double, rd_prime, rs1_prime, 3'b011, OpStore);
          default: illegal_o = 1'b1;
        endcase
      end

      2'b01: begin
        unique case (insn_i[15:13])
          3'b000:  insn_o = enc_i(imm_ci, rd_full, 3'b000, rd_full, OpImm);
          3'b001: begin
            if (rd_full == RegZero) illegal_o = 1'b1;
            else insn_o = enc_i(imm_ci, rd_full, 3'b000, rd_full, OpImm32);
          end
          3'b010:  insn_o = enc_i(imm_ci, RegZero, 3'b000, rd_full, OpImm);
          3'b011: begin
            if (rd_full == RegSp) begin
              if (imm_addi16sp == '0) illegal_o = 1'b1;
              else insn_o = enc_i(imm_addi16sp, RegSp, 3'b000, RegSp, OpImm);
            end else begin
              if ({insn_i[12], insn_i[6:2]} == '0) illegal_o = 1'b1;
              else insn_o = {imm_lui, rd_full, OpLui};
            end
          end
          3'b100: begin
            unique case (insn_i[11:10])
              2'b00: insn_o = enc_i({6'b000000, shamt}, rs1_prime, 3'b101, rs1_prime, OpImm);
              2'b01: insn_o = enc_i({6'b010000, shamt}, rs1_prime, 3'b101, rs1_prime, OpImm);
              2'b10: insn_o = enc_i(imm_ci, rs1_prime, 3'b111, rs1_prime, OpImm);
              default: begin
                unique case ({
                  insn_i[12], insn_i[6:5]
                })
                  3'b000: insn_o = enc_r(7'b0100000, rd_prime, rs1_prime, 3'b000, rs1_prime, OpReg);
                  3'b001: insn_o = enc_r(7'b0000000, rd_prime, rs1_prime, 3'b100, rs1_prime, OpReg);
                  3'b010: insn_o = enc_r(7'b0000000, rd_prime, rs1_prime, 3'b110, rs1_prime, OpReg);
                  3'b011: insn_o = enc_r(7'b0000000, rd_prime, rs1_prime, 3'b111, rs1_prime, OpReg);
                  3'b100:
                  insn_o = enc_r(7'b0100000, rd_prime, rs1_prime, 3'b000, rs1_prime, OpReg32);
                  3'b101:
                  insn_o = enc_r(7'b0000000, rd_prime, rs1_prime, 3'b000, rs1_prime, OpReg32);
                  default: illegal_o = 1'b1;
                endcase
              end
            endcase
          end
          3'b101:  insn_o = enc_j(imm_cj);
          3'b110:  insn_o = enc_b(imm_cb, rs1_prime, 3'b000);
          default: insn_o = enc_b(imm_cb, rs1_prime, 3'b001);
        endcase
      end

      2'b10: begin
        unique case (insn_i[15:13])
          3'b000:  insn_o = enc_i({6'b000000, shamt}, rd_full, 3'b001, rd_full, OpImm);
          3'b001:  insn_o = enc_i(uimm_ldsp, RegSp, 3'b011, rd_full, OpLoadFp);
          3'b010: begin
            if (rd_full == RegZero) illegal_o = 1'b1;
            else insn_o = enc_i(uimm_lwsp, RegSp, 3'b010, rd_full, OpLoad);
          end
          3'b011: begin
            if (rd_full == RegZero) illegal_o = 1'b1;
            else insn_o = enc_i(uimm_ldsp, RegSp, 3'b011, rd_full, OpLoad);
          end
          3'b100: begin
            if (!insn_i[12]) begin
              if (rs2_full != RegZero)
                insn_o = enc_r(7'b0000000, rs2_full, RegZero, 3'b000, rd_full, OpReg);
              else if (rd_full == RegZero) illegal_o = 1'b1;
              else insn_o = enc_i(12'd0, rd_full, 3'b000, RegZero, OpJalr);
            end else begin
              if (rs2_full != RegZero)
                insn_o = enc_r(7'b0000000, rs2_full, rd_full, 3'b000, rd_full, OpReg);
              else if (rd_full == RegZero) insn_o = Ebreak;
              else insn_o = enc_i(12'd0, rd_full, 3'b000, RegRa, OpJalr);
            end
          end
          3'b101:  insn_o = enc_s(uimm_sdsp, rs2_full, RegSp, 3'b011, OpStoreFp);
          3'b110:  insn_o = enc_s(uimm_swsp, rs2_full, RegSp, 3'b010, OpStore);
          default: insn_o = enc_s(uimm_sdsp, rs2_full, RegSp, 3'b011, OpStore);
        endcase
      end

      // Not a compressed encoding
      default: illegal_o = 1'b1;
    endcase

    if (illegal_o) insn_o = {16'b0, insn_i};
  end

endmodule
