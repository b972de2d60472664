module tb_lib_rr_pick_harness #(
    parameter int N = 8,
    parameter int CYCLES = 12_000
) (
    input  logic i_clk,
    output logic o_done,
    output int   o_errors
);

  localparam int INDEX_W = (N > 1) ? $clog2(N) : 1;
  localparam int FAIR_START = CYCLES / 2;
  localparam int ROUNDS = 20;

  logic               rst_n;
  logic [      N-1:0] req;
  logic               advance;
  logic               valid;
  logic [      N-1:0] grant;
  logic [INDEX_W-1:0] index;

  int                 pointer;
  int                 waited     [N];
  int                 served     [N];
  int                 cycle;
  int                 reset_left;
  int                 density;
  int                 max_wait;
  int                 errors;

  ocn_rr_pick #(
      .N(N)
  ) u_dut (
      .i_clk    (i_clk),
      .i_rst_n  (rst_n),
      .i_req    (req),
      .i_advance(advance),
      .o_valid  (valid),
      .o_grant  (grant),
      .o_index  (index)
  );

  task automatic fail(string what);
    if (errors == 0) begin
      $display("%m: cycle %0d: %s", cycle, what);
    end
    errors++;
  endtask

  // first requester at or after the pointer, wrapping, or -1
  function automatic int expected_index(logic [N-1:0] requests, int from);
    for (int step = 0; step < N; step++) begin
      if (requests[(from+step)%N]) begin
        return (from + step) % N;
      end
    end
    return -1;
  endfunction

  initial begin
    pointer = 0;
    cycle = 0;
    reset_left = 3;
    density = 50;
    max_wait = 0;
    errors = 0;
    rst_n = 1'b0;
    req = '0;
    advance = 1'b0;
    for (int i = 0; i < N; i++) begin
      waited[i] = 0;
      served[i] = 0;
    end
  end

  assign o_done   = cycle >= CYCLES + ROUNDS * N + 2;
  assign o_errors = errors;

  always @(posedge i_clk) begin
    int           expect_index;
    int           reset_next;
    logic [N-1:0] expect_grant;
    logic [N-1:0] next_req;
    cycle <= cycle + 1;

    // grant against the model pointer
    expect_index = expected_index(req, pointer);
    expect_grant = '0;
    if (expect_index >= 0) begin
      expect_grant[expect_index] = 1'b1;
    end
    if (!rst_n) begin
      pointer <= 0;
    end else begin
      if (valid != (expect_index >= 0) || grant != expect_grant ||
          (valid && index != INDEX_W'(expect_index))) begin
        fail($sformatf(
             "req %h pointer %0d: valid %0d grant %h index %0d", req, pointer, valid, grant, index
             ));
      end
      if (advance && expect_index >= 0) begin
        pointer <= (expect_index + 1) % N;
      end
    end

    // waiting time of held requests, counted in grants to others
    if (rst_n && cycle >= FAIR_START && advance && expect_index >= 0) begin
      for (int i = 0; i < N; i++) begin
        if (i == expect_index) begin
          waited[i] <= 0;
          served[i] <= served[i] + 1;
        end else if (req[i]) begin
          waited[i] <= waited[i] + 1;
          if (waited[i] + 1 > N - 1) begin
            fail($sformatf("requester %0d passed over %0d times", i, waited[i] + 1));
          end
          if (waited[i] + 1 > max_wait) begin
            max_wait <= waited[i] + 1;
          end
        end
      end
    end

    // reset at start and once in mid-traffic
    reset_next = reset_left > 0 ? reset_left - 1 : 0;
    if (cycle == CYCLES / 4) begin
      reset_next = 2;
    end
    reset_left <= reset_next;
    rst_n <= reset_next == 0;

    // random requests, then requests held until granted, then every requester
    if (cycle % 200 == 0) begin
      density <= $urandom_range(3) == 0 ? 100 : $urandom_range(1, 90);
    end
    next_req = req;
    for (int i = 0; i < N; i++) begin
      if (cycle < FAIR_START) begin
        next_req[i] = $urandom_range(99) < density;
      end else if (cycle < CYCLES) begin
        if (rst_n && advance && i == expect_index) begin
          next_req[i] = 1'b0;
        end else if (!req[i]) begin
          next_req[i] = $urandom_range(99) < density;
        end
      end else begin
        next_req[i] = 1'b1;
      end
    end
    req <= next_req;
    advance <= next_req != '0 && (cycle >= CYCLES || $urandom_range(99) < 70);

    // equal shares once every requester is busy
    if (cycle == CYCLES) begin
      for (int i = 0; i < N; i++) begin
        served[i] <= 0;
      end
    end
    if (cycle == CYCLES + ROUNDS * N + 1) begin
      for (int i = 0; i < N; i++) begin
        if (served[i] != ROUNDS) begin
          fail($sformatf("requester %0d served %0d times in %0d rounds", i, served[i], ROUNDS));
        end
      end
      if (max_wait != N - 1) begin
        fail($sformatf("longest wait %0d grants, expected %0d", max_wait, N - 1));
      end
    end
  end

endmodule
