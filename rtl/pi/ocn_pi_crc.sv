module ocn_pi_crc
  import ocn_pkg::*;
  import ocn_pi_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic  i_adv,
    input logic  i_valid,
    input data_t i_data,
    input qcnt_t i_count,
    input logic  i_end,
    input qcnt_t i_cut,
    input logic  i_skip,
    input base_e i_base,
    input crc_t  i_seed,

    output crc_t o_guard,
    output crc_t o_carry
);

  localparam qmask_t QWORD_MASK = crc_qword_masks();
  localparam smask_t SHIFT_1 = crc_shift_masks(QWORD_W);
  localparam smask_t SHIFT_2 = crc_shift_masks(2 * QWORD_W);
  localparam smask_t SHIFT_3 = crc_shift_masks(3 * QWORD_W);
  localparam smask_t SHIFT_4 = crc_shift_masks(4 * QWORD_W);

  // first stage: each qword alone
  crc_t [QWORDS-1:0] part;
  logic valid_1_r;
  crc_t [QWORDS-1:0] part_r;
  qcnt_t count_r;
  logic end_r;
  qcnt_t cut_r;
  qcnt_t head_from_r;
  base_e base_1_r;

  // second stage: qwords placed as if the message ended at a given qword
  crc_t [QWORDS-1:0] head_part;
  crc_t [QWORDS:0] upto;
  crc_t [QWORDS:0] head_upto;
  crc_t term;
  crc_t head;
  qcnt_t shift;
  logic valid_2_r;
  crc_t term_r;
  crc_t head_r;
  logic restart_r;
  qcnt_t shift_r;
  base_e base_2_r;

  // third stage: running state
  crc_t state_r;
  crc_t base;
  crc_t shifted;
  crc_t sum;
  crc_t guard_r;

  always_comb begin
    for (int q = 0; q < QWORDS; q++) begin
      part[q] = crc_qword(QWORD_MASK, i_data[QWORD_W*q+:QWORD_W]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_1_r <= 1'b0;
      valid_2_r <= 1'b0;
    end else if (i_adv) begin
      valid_1_r <= i_valid;
      valid_2_r <= valid_1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_adv) begin
      part_r <= part;
      count_r <= i_count;
      end_r <= i_end;
      cut_r <= i_cut;
      head_from_r <= i_cut + qcnt_t'(i_skip);
      base_1_r <= i_base;
    end
  end

  // upto[e] covers qwords below e; head_upto[e] only those from the next
  // block's first qword on
  function automatic crc_t upto_crc(crc_t [QWORDS-1:0] parts, int e);
    crc_t value;
    value = '0;
    for (int q = 0; q < e; q++) begin
      case (e - 1 - q)
        0: value = value ^ parts[q];
        1: value = value ^ crc_shift(SHIFT_1, parts[q]);
        2: value = value ^ crc_shift(SHIFT_2, parts[q]);
        default: value = value ^ crc_shift(SHIFT_3, parts[q]);
      endcase
    end
    return value;
  endfunction

  always_comb begin
    for (int q = 0; q < QWORDS; q++) begin
      head_part[q] = (qcnt_t'(q) >= head_from_r) ? part_r[q] : '0;
    end
    for (int e = 0; e <= QWORDS; e++) begin
      upto[e] = upto_crc(part_r, e);
      head_upto[e] = upto_crc(head_part, e);
    end
  end

  // a block that ends in the beat closes at the cut, and the rest of the beat
  // starts the next block from a zero state
  always_comb begin
    term  = '0;
    head  = '0;
    shift = end_r ? cut_r : count_r;
    for (int e = 0; e <= QWORDS; e++) begin
      if (shift == qcnt_t'(e)) begin
        term = upto[e];
      end
      if (count_r == qcnt_t'(e) && end_r) begin
        head = head_upto[e];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_adv) begin
      term_r <= term;
      head_r <= head;
      restart_r <= end_r;
      shift_r <= shift;
      base_2_r <= base_1_r;
    end
  end

  always_comb begin
    case (base_2_r)
      BASE_ZERO: base = '0;
      BASE_SEED: base = i_seed;
      default:   base = state_r;
    endcase
    case (shift_r)
      3'd0: shifted = base;
      3'd1: shifted = crc_shift(SHIFT_1, base);
      3'd2: shifted = crc_shift(SHIFT_2, base);
      3'd3: shifted = crc_shift(SHIFT_3, base);
      default: shifted = crc_shift(SHIFT_4, base);
    endcase
    sum = shifted ^ term_r;
  end

  assign o_carry = restart_r ? head_r : sum;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= '0;
    end else if (i_adv && valid_2_r) begin
      state_r <= o_carry;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_adv) begin
      guard_r <= sum;
    end
  end

  assign o_guard = guard_r;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_1_r && end_r |-> head_from_r <= count_r)
  else $error("ocn_pi_crc: block ends past the beat");
`endif

endmodule
