// Reference phase of every tag and the invariants that tie it to the tag
// pool's state RAM, pipeline, output queues and free list. The including
// harness names the pool instance dut, has the parameter INDUCT and provides
// rst_n and the handshakes.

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

always_ff @(posedge i_clk) begin
  if (!rst_n) begin
    for (int t = 0; t < NUM_TAG; t++) begin
      phase_r[t] <= TS_FREE;
    end
    moving_r <= '0;
  end else begin
    if (take) begin
      phase_r[take_tag] <= TS_TAKEN;
    end
    if (alloc) begin
      phase_r[alloc_tag] <= (alloc_kind inside {TA_DISPATCH, TA_ERROR}) ? TS_OPEN : TS_DROPPED;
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

// The invariants below are asserted only by the unbounded forms (INDUCT),
// because they slow the bounded proofs several times over.
if (INDUCT) begin : g_inv

// fields of a state word that decide phases and transfers
function automatic logic [5:0] state_ctl(tag_state_t state);
  return {state.phase, state.admin, state.active, state.err};
endfunction

// state of each tag after the write in the newest history entry
tag_state_t eff_state[NUM_TAG];

always_comb begin
  for (int t = 0; t < NUM_TAG; t++) begin
    eff_state[t] = tag_state_t'(dut.u_state_ram.g_flop.mem[t]);
    if (dut.hist1_valid_r && dut.hist1_tag_r == tag_t'(t)) begin
      eff_state[t] = dut.hist1_state_r;
    end
  end
end

// events of each tag in the pipeline, the input skids and the end lookup
logic stage_valid[3];
event_t stage_event[3];

assign stage_valid[0] = dut.p1_valid_r;
assign stage_valid[1] = dut.p2_valid_r;
assign stage_valid[2] = dut.p3_valid_r;
assign stage_event[0] = dut.p1_r;
assign stage_event[1] = dut.p2_r;
assign stage_event[2] = dut.p3_r;

logic [2:0] alloc_fly[NUM_TAG];
logic [2:0] rel_fly[NUM_TAG];
logic [2:0] end_fly[NUM_TAG];
logic [3:0] cpl_occ[NUM_TAG];
logic [3:0] xfer_occ[NUM_TAG];
logic [3:0] free_occ[NUM_TAG];
logic [3:0] cpl_pushers;
logic [3:0] xfer_pushers;
cpl_release_t rel_out;
cpl_release_t rel_skid;
xfer_end_t end_out;
xfer_end_t end_skid;

assign rel_out = dut.u_intake.u_rel_skid.out_data_r;
assign rel_skid = dut.u_intake.u_rel_skid.skid_data_r;
assign end_out = dut.u_intake.u_end_skid.out_data_r;
assign end_skid = dut.u_intake.u_end_skid.skid_data_r;

always_comb begin
  cpl_pushers = 4'(dut.p4_cpl_r);
  xfer_pushers = 4'(dut.p4_xfer_r);
  for (int s = 0; s < 3; s++) begin
    if (stage_valid[s] && (stage_event[s].kind inside {EV_CPL, EV_END}
        || (stage_event[s].kind == EV_ALLOC && stage_event[s].akind == TA_ERROR))) begin
      cpl_pushers = cpl_pushers + 1'b1;
    end
    if (stage_valid[s] && stage_event[s].kind == EV_XFER) begin
      xfer_pushers = xfer_pushers + 1'b1;
    end
  end
  for (int t = 0; t < NUM_TAG; t++) begin
    alloc_fly[t] = '0;
    rel_fly[t] = '0;
    end_fly[t] = '0;
    for (int s = 0; s < 3; s++) begin
      if (stage_valid[s] && stage_event[s].tag == tag_t'(t)) begin
        if (stage_event[s].kind == EV_ALLOC) alloc_fly[t] = alloc_fly[t] + 1'b1;
        if (stage_event[s].kind == EV_REL) rel_fly[t] = rel_fly[t] + 1'b1;
        if (stage_event[s].kind == EV_END) end_fly[t] = end_fly[t] + 1'b1;
      end
    end
    if (dut.u_intake.u_rel_skid.out_valid_r && rel_out.tag == tag_t'(t)) begin
      rel_fly[t] = rel_fly[t] + 1'b1;
    end
    if (dut.u_intake.u_rel_skid.skid_valid_r && rel_skid.tag == tag_t'(t)) begin
      rel_fly[t] = rel_fly[t] + 1'b1;
    end
    if (dut.u_intake.u_end_skid.out_valid_r && end_out.tag == tag_t'(t)) begin
      end_fly[t] = end_fly[t] + 1'b1;
    end
    if (dut.u_intake.u_end_skid.skid_valid_r && end_skid.tag == tag_t'(t)) begin
      end_fly[t] = end_fly[t] + 1'b1;
    end

    // completion requests and transfers queued or being queued
    cpl_occ[t] = 4'(dut.p4_cpl_r && dut.p4_tag_r == tag_t'(t));
    xfer_occ[t] = 4'(dut.p4_xfer_r && dut.p4_tag_r == tag_t'(t));
    for (int i = 0; i < 8; i++) begin
      if (4'(i) < dut.u_cpl_fifo.count_r
          && cpl_req_t'(dut.u_cpl_fifo.mem_r[3'(dut.u_cpl_fifo.rd_ptr_r + 3'(i))]).tag
          == tag_t'(t)) begin
        cpl_occ[t] = cpl_occ[t] + 1'b1;
      end
      if (4'(i) < dut.u_xfer_fifo.count_r
          && xfer_t'(dut.u_xfer_fifo.mem_r[3'(dut.u_xfer_fifo.rd_ptr_r + 3'(i))]).tag
          == tag_t'(t)) begin
        xfer_occ[t] = xfer_occ[t] + 1'b1;
      end
    end

    // free list, output stage first and then the RAM
    free_occ[t] = '0;
    if (dut.u_free.u_recycled.head_valid_r && dut.u_free.u_recycled.head_data_r == tag_t'(t)) begin
      free_occ[t] = free_occ[t] + 1'b1;
    end
    if (dut.u_free.u_recycled.next_valid_r && dut.u_free.u_recycled.next_data_r == tag_t'(t)) begin
      free_occ[t] = free_occ[t] + 1'b1;
    end
    if (dut.u_free.u_recycled.rd_pending_r
        && dut.u_free.u_recycled.u_ram.o_rd_data == tag_t'(t)) begin
      free_occ[t] = free_occ[t] + 1'b1;
    end
    for (int i = 0; i < 8; i++) begin
      if (4'(i) < dut.u_free.u_recycled.ram_count_r
          && dut.u_free.u_recycled.u_ram.g_flop.mem[3'(dut.u_free.u_recycled.rd_ptr_r + 3'(i))]
          == tag_t'(t)) begin
        free_occ[t] = free_occ[t] + 1'b1;
      end
    end
  end
end

// queue bookkeeping
always_comb begin
  if (rst_n) begin
    assert (dut.u_cpl_fifo.count_r <= 4'd8);
    assert (3'(dut.u_cpl_fifo.wr_ptr_r - dut.u_cpl_fifo.rd_ptr_r) == dut.u_cpl_fifo.count_r[2:0]);
    assert (dut.u_xfer_fifo.count_r <= 4'd8);
    assert (3'(dut.u_xfer_fifo.wr_ptr_r - dut.u_xfer_fifo.rd_ptr_r)
        == dut.u_xfer_fifo.count_r[2:0]);
    assert (dut.u_cpl_fifo.count_r + cpl_pushers <= 4'd8);
    assert (dut.u_xfer_fifo.count_r + xfer_pushers <= 4'd8);
    assert (dut.u_free.u_recycled.count_r == dut.u_free.u_recycled.ram_count_r
        + 4'(dut.u_free.u_recycled.rd_pending_r) + 4'(dut.u_free.u_recycled.head_valid_r)
        + 4'(dut.u_free.u_recycled.next_valid_r));
    assert (dut.u_free.u_recycled.ram_count_r <= 4'd8);
    assert (!dut.u_free.u_recycled.next_valid_r || dut.u_free.u_recycled.head_valid_r);
    assert (!(dut.u_free.u_recycled.rd_pending_r && dut.u_free.u_recycled.head_valid_r
        && dut.u_free.u_recycled.next_valid_r));
    assert (dut.u_free.u_recycled.ram_wr_ptr_r == dut.u_free.u_recycled.wr_ptr_r);
    assert (3'(dut.u_free.u_recycled.wr_ptr_r - dut.u_free.u_recycled.rd_ptr_r)
        == dut.u_free.u_recycled.ram_count_r[2:0]);
    assert (!dut.u_intake.u_rel_skid.skid_valid_r || dut.u_intake.u_rel_skid.out_valid_r);
    assert (!dut.u_intake.u_end_skid.skid_valid_r || dut.u_intake.u_end_skid.out_valid_r);
    assert (dut.u_free.next_r <= 4'(NUM_TAG));
    assert (dut.alloc_mark <= dut.u_free.next_r);
  end
end

// The queues and ports of the pool open one edge after rst_n rises, and
// nothing reaches the last stage before then.
logic running_r;

always_ff @(posedge i_clk) running_r <= rst_n;

always_comb begin
  if (rst_n) begin
    assert (dut.u_free.running_r == running_r && dut.u_intake.running_r == running_r);
    assert (dut.u_free.u_recycled.running_r == running_r);
    assert (dut.u_intake.u_fw_skid.running_r == running_r);
    assert (dut.u_intake.u_be_skid.running_r == running_r);
    assert (dut.u_intake.u_end_skid.running_r == running_r);
    assert (dut.u_intake.u_rel_skid.running_r == running_r);
    assert (dut.u_intake.u_qb_skid.running_r == running_r);
    assert (dut.u_xfer_fifo.running_r == running_r && dut.u_cpl_fifo.running_r == running_r);
    assert (dut.u_fw_done_fifo.running_r == running_r);
    assert (dut.u_be_done_fifo.running_r == running_r);
    assert (dut.u_fw_done_out.running_r == running_r);
    assert (dut.u_be_done_out.running_r == running_r);
    assert (dut.u_evt_fifo.running_r == running_r);
    if (!running_r) begin
      assert (!dut.p4_xfer_r && !dut.p4_done_r && !dut.p4_cpl_r && !dut.p4_evt_r);
      assert (!dut.p4_free_r);
    end
  end
end

// every tag
always_comb begin
  if (rst_n) begin
    for (int t = 0; t < NUM_TAG; t++) begin
      assert (free_occ[t] <= 4'd1);
      assert (cpl_occ[t] <= 4'd1);
      assert (xfer_occ[t] + 4'(moving_r[t]) + 4'(end_fly[t]) <= 4'd1);
      assert (rel_fly[t] <= 3'd1);
      assert (alloc_fly[t] <= 3'd1);
      if (free_occ[t] != '0) begin
        assert (phase_r[t] == TS_FREE);
      end
      if ((TAG_W + 1)'(t) >= dut.u_free.next_r) begin
        assert (phase_r[t] == TS_FREE && free_occ[t] == '0);
      end else if (phase_r[t] == TS_FREE) begin
        assert (free_occ[t] == 4'd1);
      end
      if ((TAG_W + 1)'(t) >= dut.alloc_mark) begin
        assert (phase_r[t] == TS_FREE || phase_r[t] == TS_TAKEN);
        assert (cpl_occ[t] == '0 && xfer_occ[t] == '0 && !moving_r[t] && end_fly[t] == '0);
        assert (rel_fly[t] == '0 && alloc_fly[t] == '0);
        assert (!(dut.p4_free_r && dut.p4_tag_r == tag_t'(t)));
        if ((TAG_W + 1)'(t) < dut.u_free.next_r) begin
          assert (phase_r[t] == TS_TAKEN);
        end
      end else begin
        // a fresh tag has no state word until its allocation is stepped
        if (alloc_fly[t] != '0) begin
          assert (xfer_occ[t] == '0 && !moving_r[t] && end_fly[t] == '0);
          assert (cpl_occ[t] == '0 && rel_fly[t] == '0);
          assert (!(dut.p4_free_r && dut.p4_tag_r == tag_t'(t)));
        end else begin
          if (eff_state[t].phase == PH_HELD) begin
            assert (eff_state[t].active);
          end
          if (eff_state[t].active) begin
            assert (eff_state[t].phase == PH_DISP || eff_state[t].phase == PH_HELD);
          end
          assert ((xfer_occ[t] + 4'(moving_r[t]) + 4'(end_fly[t]) == 4'd1)
              == eff_state[t].active);
        end
        case (phase_r[t])
          TS_FREE, TS_TAKEN: begin
            assert (eff_state[t].phase == PH_FREE && !eff_state[t].active);
            assert (cpl_occ[t] == '0 && rel_fly[t] == '0 && alloc_fly[t] == '0);
            assert (!(dut.p4_free_r && dut.p4_tag_r == tag_t'(t)));
          end
          TS_OPEN: begin
            assert (rel_fly[t] == '0);
            if (alloc_fly[t] != '0) begin
              assert (cpl_occ[t] == '0);
            end else begin
              assert (eff_state[t].phase != PH_FREE);
              assert ((cpl_occ[t] == 4'd1) == (eff_state[t].phase == PH_DONE
                  || eff_state[t].phase == PH_HWCPL));
            end
            assert (!(dut.p4_free_r && dut.p4_tag_r == tag_t'(t)));
          end
          TS_DROPPED: begin
            assert (cpl_occ[t] == '0 && rel_fly[t] == '0);
            if (alloc_fly[t] == '0) begin
              assert (eff_state[t].phase == PH_FREE && !eff_state[t].active);
              assert (dut.p4_free_r && dut.p4_tag_r == tag_t'(t));
            end
          end
          TS_CPL_OUT: begin
            assert (eff_state[t].phase == PH_DONE || eff_state[t].phase == PH_HWCPL);
            assert (cpl_occ[t] == '0 && rel_fly[t] == '0 && alloc_fly[t] == '0);
            assert (!(dut.p4_free_r && dut.p4_tag_r == tag_t'(t)));
          end
          TS_RELEASED: begin
            assert (cpl_occ[t] == '0 && alloc_fly[t] == '0);
            if (rel_fly[t] != '0) begin
              assert (eff_state[t].phase == PH_DONE || eff_state[t].phase == PH_HWCPL);
              assert (!(dut.p4_free_r && dut.p4_tag_r == tag_t'(t)));
            end else begin
              assert (eff_state[t].phase == PH_FREE && !eff_state[t].active);
              assert (dut.p4_free_r && dut.p4_tag_r == tag_t'(t));
            end
          end
          default: assert (1'b0);
        endcase
      end
    end
  end
end

// the state word seen by the step is the latest one of its tag, and the
// word read a stage earlier is the RAM word unless a newer write is forwarded
always_comb begin
  if (rst_n) begin
    if (dut.p3_valid_r && dut.p3_r.kind != EV_QB && dut.p3_known_r) begin
      assert (state_ctl(dut.cur) == state_ctl(eff_state[dut.p3_r.tag]));
    end
    // a tag event is marked known exactly when its tag was allocated since
    // reset, or an allocation of the fresh tag entered behind it
    if (dut.p2_valid_r && !(dut.p2_r.kind inside {EV_QB, EV_ALLOC})) begin
      if (dut.p2_known_r) begin
        assert ({1'b0, dut.p2_r.tag} < dut.alloc_mark);
      end else if ({1'b0, dut.p2_r.tag} < dut.alloc_mark) begin
        assert (dut.p1_valid_r && dut.p1_r.kind == EV_ALLOC && dut.p1_r.tag == dut.p2_r.tag
            && !dut.p1_seen_r);
      end
    end
    if (dut.p3_valid_r && !(dut.p3_r.kind inside {EV_QB, EV_ALLOC})) begin
      if (dut.p3_known_r) begin
        assert ({1'b0, dut.p3_r.tag} < dut.alloc_mark);
      end else if ({1'b0, dut.p3_r.tag} < dut.alloc_mark) begin
        assert ((dut.p1_valid_r && dut.p1_r.kind == EV_ALLOC && dut.p1_r.tag == dut.p3_r.tag
            && !dut.p1_seen_r) || (dut.p2_valid_r && dut.p2_r.kind == EV_ALLOC
            && dut.p2_r.tag == dut.p3_r.tag && !dut.p2_known_r));
      end
    end
    if (dut.p2_valid_r && dut.p2_r.kind == EV_ALLOC) begin
      assert ({1'b0, dut.p2_r.tag} < dut.alloc_mark);
    end
    if (dut.p3_valid_r && dut.p3_r.kind == EV_ALLOC) begin
      assert ({1'b0, dut.p3_r.tag} < dut.alloc_mark);
    end
    // events ahead of the first allocation of a tag saw it unknown
    if (dut.p1_valid_r && dut.p1_r.kind == EV_ALLOC && !dut.p1_seen_r) begin
      assert (!(dut.p2_valid_r && dut.p2_r.kind != EV_QB && dut.p2_r.tag == dut.p1_r.tag
          && dut.p2_known_r));
      assert (!(dut.p3_valid_r && dut.p3_r.kind != EV_QB && dut.p3_r.tag == dut.p1_r.tag
          && dut.p3_known_r));
    end
    if (dut.p2_valid_r && dut.p2_r.kind == EV_ALLOC && !dut.p2_known_r) begin
      assert (!(dut.p3_valid_r && dut.p3_r.kind != EV_QB && dut.p3_r.tag == dut.p2_r.tag
          && dut.p3_known_r));
    end

    // event kinds in range
    for (int st = 0; st < 3; st++) begin
      if (stage_valid[st]) begin
        assert (stage_event[st].kind <= EV_QB);
      end
    end

    // RAM address copies
    if (dut.p1_valid_r) begin
      assert (dut.p1_state_tag_r == dut.p1_r.tag && dut.p1_info_tag_r == dut.p1_r.tag);
      assert (dut.p1_words_tag_r == dut.p1_r.tag && dut.p1_ctx_tag_r == dut.p1_r.tag);
    end
    if (dut.p3_valid_r) begin
      assert (dut.p3_words_tag_r == dut.p3_r.tag);
    end

    // a recycled tag is free in the RAM while its allocation is on its way
    if (dut.p1_valid_r && dut.p1_r.kind == EV_ALLOC && dut.p1_seen_r) begin
      assert (eff_state[dut.p1_r.tag].phase == PH_FREE && !eff_state[dut.p1_r.tag].active);
    end
    if (dut.p2_valid_r && dut.p2_r.kind == EV_ALLOC && dut.p2_known_r) begin
      assert (eff_state[dut.p2_r.tag].phase == PH_FREE && !eff_state[dut.p2_r.tag].active);
    end
    if (dut.p3_valid_r && dut.p3_r.kind == EV_ALLOC && dut.p3_known_r) begin
      assert (eff_state[dut.p3_r.tag].phase == PH_FREE && !eff_state[dut.p3_r.tag].active);
    end
    for (int st = 0; st < 3; st++) begin
      if (stage_valid[st] && stage_event[st].kind == EV_ALLOC) begin
        assert (phase_r[stage_event[st].tag] == ((stage_event[st].akind inside {TA_DISPATCH, TA_ERROR})
            ? TS_OPEN : TS_DROPPED));
      end
    end
    if (dut.hist2_valid_r) begin
      assert (state_ctl(dut.u_state_ram.g_flop.mem[dut.hist2_tag_r]) == state_ctl(dut.hist2_state_r));
    end

    if (dut.p2_valid_r && dut.p2_r.kind != EV_QB && !dut.p2_fwd1 && !dut.p2_fwd2) begin
      assert (state_ctl(dut.p2_fwd3 ? dut.hist2_state_r : dut.state_ram)
          == state_ctl(dut.u_state_ram.g_flop.mem[dut.p2_r.tag]));
    end
  end
end

end
