module ocn_fifo_ram #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_in_valid,
    output logic                       o_in_ready,
    input  logic [          WIDTH-1:0] i_in_data,
    output logic                       o_out_valid,
    input  logic                       i_out_ready,
    output logic [          WIDTH-1:0] o_out_data,
    output logic [$clog2(DEPTH+1)-1:0] o_count
);

  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam logic [PTR_W-1:0] LAST = PTR_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(DEPTH);

  logic [COUNT_W-1:0] count_r;
  logic               running_r;
  logic [COUNT_W-1:0] ram_count_r;
  logic [  PTR_W-1:0] wr_ptr_r;
  logic [  PTR_W-1:0] ram_wr_ptr_r;
  logic [  PTR_W-1:0] rd_ptr_r;
  logic               rd_pending_r;
  logic               head_valid_r;
  logic [  WIDTH-1:0] head_data_r;
  logic               next_valid_r;
  logic [  WIDTH-1:0] next_data_r;
  logic               push;
  logic               pop;
  logic               bypass;
  logic               ram_wr;
  logic               ram_rd;
  logic               stage_valid;
  logic [  WIDTH-1:0] stage_data;
  logic [  WIDTH-1:0] ram_rd_data;
  logic [        1:0] stage_used;

  assign o_in_ready = running_r && (count_r != FULL);
  assign o_out_valid = head_valid_r;
  assign o_out_data = head_data_r;
  assign o_count = count_r;

  assign push = i_in_valid && o_in_ready;
  assign pop = head_valid_r && i_out_ready;

  // Output stage slots in use after this cycle's pop, counting a read in flight.
  // A new read is issued only into a free slot, so the two-entry stage never
  // overflows and a steady stream keeps one read per cycle.
  assign stage_used = 2'(head_valid_r) + 2'(next_valid_r) + 2'(rd_pending_r) - 2'(pop);

  // words go straight to the output stage while nothing older sits behind it
  assign bypass = push && ram_count_r == '0 && !rd_pending_r && stage_used != 2'd2;
  assign ram_wr = push && !bypass;
  assign ram_rd = ram_count_r != '0 && stage_used != 2'd2;

  assign stage_valid = bypass || rd_pending_r;
  assign stage_data = rd_pending_r ? ram_rd_data : i_in_data;

  ocn_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .i_clk    (i_clk),
      .i_wr_en  (ram_wr),
      .i_wr_addr(ram_wr_ptr_r),
      .i_wr_data(i_in_data),
      .i_rd_en  (ram_rd),
      .i_rd_addr(rd_ptr_r),
      .o_rd_data(ram_rd_data)
  );

  // out of reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
    end else begin
      running_r <= 1'b1;
    end
  end

  // counts and pointers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r      <= '0;
      ram_count_r  <= '0;
      rd_ptr_r     <= '0;
      rd_pending_r <= 1'b0;
    end else begin
      if (push && !pop) begin
        count_r <= count_r + 1'b1;
      end else if (pop && !push) begin
        count_r <= count_r - 1'b1;
      end
      if (ram_wr && !ram_rd) begin
        ram_count_r <= ram_count_r + 1'b1;
      end else if (ram_rd && !ram_wr) begin
        ram_count_r <= ram_count_r - 1'b1;
      end
      if (ram_rd) begin
        rd_ptr_r <= (rd_ptr_r == LAST) ? '0 : rd_ptr_r + 1'b1;
      end
      rd_pending_r <= ram_rd;
    end
  end

  // write pointer and its RAM copy
  // In a folded macro RAM the lane decode of the write address drives every
  // mask pin, so the RAM takes a copy of the pointer to keep that load off the
  // carry of the increment. Both carry the keep attribute so that synthesis
  // does not merge them.
  (* keep *)
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r     <= '0;
      ram_wr_ptr_r <= '0;
    end else if (ram_wr) begin
      wr_ptr_r     <= (wr_ptr_r == LAST) ? '0 : wr_ptr_r + 1'b1;
      ram_wr_ptr_r <= (wr_ptr_r == LAST) ? '0 : wr_ptr_r + 1'b1;
    end
  end

  // output stage valid flags
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r <= 1'b0;
      next_valid_r <= 1'b0;
    end else if (pop) begin
      head_valid_r <= next_valid_r || stage_valid;
      next_valid_r <= next_valid_r && stage_valid;
    end else if (!head_valid_r) begin
      head_valid_r <= stage_valid;
    end else if (!next_valid_r) begin
      next_valid_r <= stage_valid;
    end
  end

  // output stage data
  always_ff @(posedge i_clk) begin
    if (pop) begin
      if (next_valid_r) begin
        head_data_r <= next_data_r;
      end else if (stage_valid) begin
        head_data_r <= stage_data;
      end
    end else if (!head_valid_r && stage_valid) begin
      head_data_r <= stage_data;
    end
    if (stage_valid && (pop ? next_valid_r : head_valid_r)) begin
      next_data_r <= stage_data;
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> count_r < FULL)
  else $error("ocn_fifo_ram: push while full");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> count_r != '0)
  else $error("ocn_fifo_ram: pop while empty");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      count_r == ram_count_r + COUNT_W'(rd_pending_r) + COUNT_W'(head_valid_r) + COUNT_W'(next_valid_r))
  else $error("ocn_fifo_ram: count does not match contents");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) next_valid_r |-> head_valid_r)
  else $error("ocn_fifo_ram: output stage out of order");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stage_valid |-> !(head_valid_r && next_valid_r && !pop))
  else $error("ocn_fifo_ram: output stage overflow");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ram_wr_ptr_r == wr_ptr_r)
  else $error("ocn_fifo_ram: RAM write pointer copy out of step");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(bypass && rd_pending_r))
  else $error("ocn_fifo_ram: bypass passed a read in flight");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_out_valid && !i_out_ready |=> o_out_valid && $stable(
      o_out_data
  ))
  else $error("ocn_fifo_ram: output changed while stalled");
  assert property (@(posedge i_clk) !i_rst_n |=> !o_in_ready)
  else $error("ocn_fifo_ram: ready in reset");
`endif

endmodule
