module ocn_pi_crc
  import ocn_pkg::*;
  import ocn_pi_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic   i_adv,
    input logic   i_valid,
    input data_t  i_data,
    input logic   i_pi,
    input qlane_t i_lane,
    input logic   i_clear,

    output crc_t o_guard
);

  localparam qmask_t QWORD_MASK = crc_qword_masks();
  localparam smask_t SHIFT_1 = crc_shift_masks(QWORD_W);
  localparam smask_t SHIFT_2 = crc_shift_masks(2 * QWORD_W);
  localparam smask_t SHIFT_3 = crc_shift_masks(3 * QWORD_W);
  localparam smask_t SHIFT_4 = crc_shift_masks(4 * QWORD_W);

  // each qword alone, then placed as if the message ended with the beat
  crc_t [QWORDS-1:0] part;
  crc_t [QWORDS-1:0] placed;
  crc_t full;
  crc_t tail;
  crc_t head;

  // second stage
  logic valid_r;
  crc_t term_r;
  crc_t head_r;
  logic restart_r;
  logic [QCNT_W-1:0] shift_r;
  crc_t state_r;
  crc_t guard_r;
  crc_t shifted;
  crc_t sum;

  always_comb begin
    for (int q = 0; q < QWORDS; q++) begin
      part[q] = crc_qword(QWORD_MASK, i_data[QWORD_W*q+:QWORD_W]);
    end
    placed[0] = crc_shift(SHIFT_3, part[0]);
    placed[1] = crc_shift(SHIFT_2, part[1]);
    placed[2] = crc_shift(SHIFT_1, part[2]);
    placed[3] = part[3];
    full = placed[0] ^ placed[1] ^ placed[2] ^ placed[3];
  end

  // the block's data ends before the PI qword, the next block starts after it
  always_comb begin
    case (i_lane)
      2'd0: begin
        tail = '0;
        head = placed[1] ^ placed[2] ^ placed[3];
      end
      2'd1: begin
        tail = part[0];
        head = placed[2] ^ placed[3];
      end
      2'd2: begin
        tail = crc_shift(SHIFT_1, part[0]) ^ part[1];
        head = placed[3];
      end
      default: begin
        tail = crc_shift(SHIFT_2, part[0]) ^ crc_shift(SHIFT_1, part[1]) ^ part[2];
        head = '0;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else if (i_adv) begin
      valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_adv) begin
      term_r <= i_pi ? tail : full;
      head_r <= (i_pi && !i_clear) ? head : '0;
      restart_r <= i_pi || i_clear;
      shift_r <= i_pi ? {1'b0, i_lane} : QCNT_W'(QWORDS);
    end
  end

  // running state, one beat per cycle
  always_comb begin
    case (shift_r)
      3'd0: shifted = state_r;
      3'd1: shifted = crc_shift(SHIFT_1, state_r);
      3'd2: shifted = crc_shift(SHIFT_2, state_r);
      3'd3: shifted = crc_shift(SHIFT_3, state_r);
      default: shifted = crc_shift(SHIFT_4, state_r);
    endcase
    sum = shifted ^ term_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= '0;
    end else if (i_adv && valid_r) begin
      state_r <= restart_r ? head_r : sum;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_adv) begin
      guard_r <= sum;
    end
  end

  assign o_guard = guard_r;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r |-> shift_r <= QCNT_W'(QWORDS))
  else $error("ocn_pi_crc: shift out of range");
`endif

endmodule
