module tb_ocn_props_tag_once
  import ocn_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic take,
    input tag_t free_tag,
    input logic alloc,
    input tag_alloc_t tag_alloc,
    input logic cpl_take,
    input tag_t cpl_tag,
    input logic release_take,
    input tag_t release_tag,
    input logic push,
    input tag_t push_tag,
    input logic xfer_take,
    input tag_t xfer_tag,
    input logic end_take,
    input tag_t end_tag,
    input logic entry,
    input tag_t entry_tag,
    input logic [TAG_W:0] alloc_mark
);

  typedef enum logic [2:0] {
    TS_FREE,
    TS_TAKEN,
    TS_OPEN,
    TS_DROPPED,
    TS_CPL_OUT,
    TS_RELEASED
  } tag_phase_e;

  tag_phase_e phase_r[NUM_TAG];
  logic [NUM_TAG-1:0] moving_r;
  tag_t taken_q[$];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int t = 0; t < NUM_TAG; t++) begin
        phase_r[t] <= TS_FREE;
      end
      moving_r <= '0;
      taken_q.delete();
    end else begin
      // The tags taken are the queue, and fresh ones sit in it in counter
      // order. Checked ahead of the updates, on the state before the edge.
      begin
        int taken_count;
        taken_count = 0;
        for (int t = 0; t < NUM_TAG; t++) begin
          if (phase_r[t] == TS_TAKEN) taken_count++;
        end
        assert (taken_count == taken_q.size())
        else
          $error("tb_ocn_props_tag_once: %0d tags taken, %0d queued", taken_count, taken_q.size());
        foreach (taken_q[i]) begin
          assert (phase_r[taken_q[i]] == TS_TAKEN)
          else $error("tb_ocn_props_tag_once: queued tag %0d not taken", taken_q[i]);
          for (int j = i + 1; j < taken_q.size(); j++) begin
            assert (taken_q[i] != taken_q[j])
            else $error("tb_ocn_props_tag_once: tag %0d queued twice", taken_q[i]);
            if ({1'b0, taken_q[i]} >= alloc_mark && {1'b0, taken_q[j]} >= alloc_mark) begin
              assert (taken_q[i] < taken_q[j])
              else
                $error(
                    "tb_ocn_props_tag_once: fresh tag %0d queued after %0d", taken_q[i], taken_q[j]
                );
            end
          end
        end
      end

      if (take) begin
        phase_r[free_tag] <= TS_TAKEN;
      end
      // checked here, ahead of the queue update in the same edge
      if (alloc) begin
        assert (taken_q.size() != 0 && tag_alloc.tag == taken_q[0])
        else $error("tb_ocn_props_tag_once: tag %0d allocated out of the order taken", tag_alloc.tag);
        if (taken_q.size() != 0) void'(taken_q.pop_front());
      end
      if (take) begin
        taken_q.push_back(free_tag);
      end
      if (alloc) begin
        phase_r[tag_alloc.tag] <= (tag_alloc.kind == TA_DROP) ? TS_DROPPED : TS_OPEN;
      end
      if (cpl_take) begin
        phase_r[cpl_tag] <= TS_CPL_OUT;
      end
      if (release_take) begin
        phase_r[release_tag] <= TS_RELEASED;
      end
      if (push) begin
        phase_r[push_tag] <= TS_FREE;
      end
      if (xfer_take) begin
        moving_r[xfer_tag] <= 1'b1;
      end
      if (end_take) begin
        moving_r[end_tag] <= 1'b0;
      end
    end
  end

  // assumptions of the tag pool proof
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      alloc |-> phase_r[tag_alloc.tag] == TS_TAKEN)
  else
    $error("tb_ocn_props_tag_once: allocation of tag %0d, which the parser did not take", tag_alloc.tag);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) end_take |-> moving_r[end_tag])
  else $error("tb_ocn_props_tag_once: transfer end of tag %0d without a transfer", end_tag);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      release_take |-> phase_r[release_tag] == TS_CPL_OUT)
  else $error("tb_ocn_props_tag_once: release of tag %0d without its completion", release_tag);

  // one tag, one command, one completion request
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> phase_r[free_tag] == TS_FREE)
  else $error("tb_ocn_props_tag_once: tag %0d handed out while in use", free_tag);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cpl_take |-> phase_r[cpl_tag] == TS_OPEN)
  else $error("tb_ocn_props_tag_once: completion request of tag %0d not open", cpl_tag);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      push |-> phase_r[push_tag] == TS_DROPPED || phase_r[push_tag] == TS_RELEASED)
  else $error("tb_ocn_props_tag_once: tag %0d freed before its release", push_tag);

  // A message naming a tag enters the pipeline after the tag's allocation. The
  // check sits at the pipeline entry because the parser may still hold the
  // allocation in its output when the back end's answer reaches the input.
  assert property (@(posedge i_clk) disable iff (!i_rst_n) entry |-> phase_r[entry_tag] != TS_TAKEN)
  else $error("tb_ocn_props_tag_once: message for tag %0d entered ahead of its allocation", entry_tag);

endmodule

bind ocn_tag_pool tb_ocn_props_tag_once u_props_tag_once (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .take        (o_free_tag_valid && i_free_tag_ready),
    .free_tag    (o_free_tag),
    .alloc       (i_tag_alloc_valid && o_tag_alloc_ready),
    .tag_alloc   (i_tag_alloc),
    .cpl_take    (o_cpl_req_valid && i_cpl_req_ready),
    .cpl_tag     (o_cpl_req.tag),
    .release_take(i_cpl_release_valid && o_cpl_release_ready),
    .release_tag (i_cpl_release.tag),
    .push        (u_free.i_push_valid),
    .push_tag    (u_free.i_push_tag),
    .xfer_take   (o_xfer_valid && i_xfer_ready),
    .xfer_tag    (o_xfer.tag),
    .end_take    (i_xfer_end_valid && o_xfer_end_ready),
    .end_tag     (i_xfer_end.tag),
    .entry       (a_valid && !(a_event.kind inside {EV_ALLOC, EV_QB})),
    .entry_tag   (a_event.tag),
    .alloc_mark  (alloc_mark)
);
