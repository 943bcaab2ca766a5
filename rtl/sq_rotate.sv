// Rotation of a row of lanes by a variable amount, in log2 stages of two-way selects. Rotating up
// moves lane l to lane l + amount, and rotating down moves it back to lane l - amount, both modulo
// the lane count.
module sq_rotate #(
    parameter type elem_t = logic,
    parameter int unsigned Lanes = 4,
    parameter bit Down = 1'b0,
    localparam int unsigned AmountBits = $clog2(Lanes)
) (
    input  elem_t [     Lanes-1:0] lanes_i,
    input  logic  [AmountBits-1:0] amount_i,
    output elem_t [     Lanes-1:0] lanes_o
);

  always_comb begin
    elem_t [Lanes-1:0] rotated;
    elem_t [Lanes-1:0] shifted;
    rotated = lanes_i;
    for (int stage = 0; stage < AmountBits; stage++) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        if (Down) shifted[lane] = rotated[(lane+(1<<stage))%Lanes];
        else shifted[lane] = rotated[(lane+Lanes-(1<<stage))%Lanes];
      end
      if (amount_i[stage]) rotated = shifted;
    end
    lanes_o = rotated;
  end

  if (Lanes != 2 ** AmountBits) begin : g_lanes_check
    $error("sq_rotate: the lane count must be a power of two");
  end

endmodule
