module tb_rd_alloc;

  import bl_pkg::*;

  localparam int unsigned CYCLES = 20000;

  logic clk;
  logic rst_n;
  logic push;
  logic [$clog2(MAX_CHANNELS)-1:0] push_channel;
  logic [$clog2(SEGBUF_REGION_WORDS)-1:0] push_word;
  logic [SEG_LEN_WIDTH-1:0] push_len;
  logic push_discard;
  logic [RD_TAG_WIDTH-1:0] push_tag;

  bl_rd_alloc_props u_props (
    .i_clk         (clk),
    .i_rst_n       (rst_n),
    .i_push        (push),
    .i_push_channel(push_channel),
    .i_push_word   (push_word),
    .i_push_len    (push_len),
    .i_push_discard(push_discard),
    .i_push_tag    (push_tag)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // percent chance
  function automatic logic chance(input int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // pushes in region order, as the transmitter makes them, whenever the window
  // has room, at a load that changes over the run
  int unsigned load;
  logic [1:0][$clog2(SEGBUF_REGION_WORDS)-1:0] next_word;
  int unsigned pushes;
  int unsigned full_cycles;

  task automatic draw_cycle();
    if (chance(1)) begin
      load = $urandom % 101;
    end
    push = rst_n && u_props.push_ready && chance(load);
    push_channel = 4'($urandom % 2);
    push_len = SEG_LEN_WIDTH'(1 + $urandom % SEG_MAX_BYTES);
    push_word = next_word[push_channel[0]];
    push_discard = chance(10);
    push_tag = RD_TAG_WIDTH'($urandom);
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    load = 50;
    next_word = '0;
    pushes = 0;
    full_cycles = 0;
    rst_n = 1'b0;
    draw_cycle();
    @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    draw_cycle();

    repeat (CYCLES) begin
      @(posedge clk);
      pushes += 32'(push);
      if (push) begin
        next_word[push_channel[0]] += 5'((32'(push_len) + 7) / 8);
      end
      full_cycles += 32'(!u_props.push_ready);
      @(negedge clk);
      draw_cycle();
    end

    $display("seed %0d: %0d pushes, %0d cycles with a full window", seed, pushes, full_cycles);
    if (pushes == 0 || full_cycles == 0) begin
      $display("TEST FAILED: the stimulus did not reach every case");
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
