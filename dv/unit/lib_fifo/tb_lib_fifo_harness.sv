module tb_lib_fifo_harness #(
    parameter int WIDTH   = 8,
    parameter int DEPTH   = 4,
    parameter bit USE_RAM = 1'b0,
    parameter int WORDS   = 3000
) (
    input  logic i_clk,
    output logic o_done,
    output int   o_errors
);

  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int STREAM_CYCLES = 300;
  localparam int STALL_START = 100;
  localparam int STALL_CYCLES = 20;
  localparam int SETTLE = 6;
  localparam int WINDOW = STALL_START - SETTLE;

  logic               rst_n;
  logic               rst_n_prev;
  logic               in_valid;
  logic               in_ready;
  logic [  WIDTH-1:0] in_data;
  logic               out_valid;
  logic               out_ready;
  logic [  WIDTH-1:0] out_data;
  logic [COUNT_W-1:0] count;

  logic [  WIDTH-1:0] model          [$];
  int                 cycle;
  int                 popped;
  int                 reset_left;
  bit                 mid_reset_done;
  int                 stream_cycle;
  int                 stream_pops;
  int                 in_percent;
  int                 out_percent;
  int                 errors;

  if (USE_RAM) begin : g_ram
    ocn_fifo_ram #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
        .i_clk      (i_clk),
        .i_rst_n    (rst_n),
        .i_in_valid (in_valid),
        .o_in_ready (in_ready),
        .i_in_data  (in_data),
        .o_out_valid(out_valid),
        .i_out_ready(out_ready),
        .o_out_data (out_data),
        .o_count    (count)
    );
  end else begin : g_flop
    ocn_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
        .i_clk      (i_clk),
        .i_rst_n    (rst_n),
        .i_in_valid (in_valid),
        .o_in_ready (in_ready),
        .i_in_data  (in_data),
        .o_out_valid(out_valid),
        .i_out_ready(out_ready),
        .o_out_data (out_data),
        .o_count    (count)
    );
  end

  function automatic logic [WIDTH-1:0] random_word();
    return WIDTH'({$urandom, $urandom});
  endfunction

  function automatic int random_percent();
    int choice[5] = '{5, 30, 50, 80, 100};
    return choice[$urandom_range(4)];
  endfunction

  task automatic fail(string what);
    if (errors == 0) begin
      $display("%m: cycle %0d: %s", cycle, what);
    end
    errors++;
  endtask

  initial begin
    cycle = 0;
    popped = 0;
    reset_left = 4;
    mid_reset_done = 1'b0;
    stream_cycle = -1;
    stream_pops = 0;
    in_percent = 50;
    out_percent = 50;
    errors = 0;
    rst_n = 1'b0;
    rst_n_prev = 1'b0;
    in_valid = 1'b0;
    out_ready = 1'b0;
    in_data = '0;
  end

  assign o_done   = stream_cycle >= STREAM_CYCLES;
  assign o_errors = errors;

  always @(posedge i_clk) begin
    int reset_next;
    cycle <= cycle + 1;

    // checks against the model for the cycle just ended, whose ready follows
    // the reset sampled at the edge that began it
    rst_n_prev <= rst_n;
    if (cycle != 0 && in_ready != (rst_n_prev && model.size() < DEPTH)) begin
      fail($sformatf("ready %0d with %0d of %0d held", in_ready, model.size(), DEPTH));
    end
    if (!rst_n) begin
      model.delete();
    end else begin
      if (count != COUNT_W'(model.size())) begin
        fail($sformatf("count %0d, model holds %0d", count, model.size()));
      end
      if (out_valid && model.size() == 0) begin
        fail("valid while empty");
      end
      if (!USE_RAM && !out_valid && model.size() != 0) begin
        fail("not valid while holding data");
      end
      if (stream_cycle >= SETTLE && !out_valid && model.size() != 0) begin
        fail("bubble in a continuous stream");
      end
      if (out_valid && out_ready) begin
        if (out_data !== model[0]) begin
          fail($sformatf("data %h, expected %h", out_data, model[0]));
        end
        void'(model.pop_front());
        popped <= popped + 1;
        if (stream_cycle >= SETTLE && stream_cycle < STALL_START) begin
          stream_pops <= stream_pops + 1;
        end
      end
      if (in_valid && in_ready) begin
        model.push_back(in_data);
      end
    end

    // throughput over the unstalled part of the stream
    if (stream_cycle == STALL_START && stream_pops < (DEPTH > 1 ? WINDOW : (WINDOW - 1) / 2)) begin
      fail($sformatf("only %0d words in %0d streaming cycles", stream_pops, WINDOW));
    end

    // reset at start and once in mid-traffic
    reset_next = reset_left;
    if (reset_left > 0) begin
      reset_next = reset_left - 1;
    end else if (!mid_reset_done && popped >= WORDS / 2) begin
      reset_next = 2 + $urandom_range(2);
      mid_reset_done <= 1'b1;
    end
    reset_left <= reset_next;
    rst_n <= reset_next == 0;

    // random mix, then a continuous stream with one consumer stall
    if (stream_cycle >= 0) begin
      stream_cycle <= stream_cycle + 1;
    end else if (popped >= WORDS) begin
      stream_cycle <= 0;
    end
    if (stream_cycle >= 0 || popped >= WORDS) begin
      in_percent  <= 100;
      out_percent <= 100;
    end else if (cycle % 256 == 0) begin
      in_percent  <= random_percent();
      out_percent <= random_percent();
    end

    // producer holds a word until it is taken
    if (!in_valid || in_ready) begin
      in_valid <= $urandom_range(99) < in_percent;
      in_data  <= random_word();
    end
    if (stream_cycle + 1 >= STALL_START && stream_cycle + 1 < STALL_START + STALL_CYCLES) begin
      out_ready <= 1'b0;
    end else begin
      out_ready <= $urandom_range(99) < out_percent;
    end
  end

endmodule
