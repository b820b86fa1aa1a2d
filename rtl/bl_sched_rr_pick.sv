module bl_sched_rr_pick #(
  parameter int unsigned WIDTH = 16
) (
  input  logic [        WIDTH-1:0] i_request,
  input  logic [$clog2(WIDTH)-1:0] i_last,
  output logic [        WIDTH-1:0] o_grant,
  output logic [$clog2(WIDTH)-1:0] o_index
);

  logic [WIDTH-1:0] after_last;
  logic [WIDTH-1:0] masked;
  logic [WIDTH-1:0] search;

  // positions strictly above the last winner go first
  always_comb begin
    for (int i = 0; i < WIDTH; i++) begin
      after_last[i] = (i > int'(i_last));
    end
  end

  assign masked  = i_request & after_last;
  assign search  = (|masked) ? masked : i_request;
  assign o_grant = search & (~search + WIDTH'(1));

  always_comb begin
    o_index = '0;
    for (int i = 0; i < WIDTH; i++) begin
      if (o_grant[i]) begin
        o_index = o_index | $clog2(WIDTH)'(i);
      end
    end
  end

`ifndef SYNTHESIS
  always_comb begin
    assert final ($onehot0(o_grant));
    assert final ((o_grant & ~i_request) == '0);
    assert final ((|o_grant) == (|i_request));
  end
`endif

endmodule
