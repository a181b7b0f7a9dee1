// Register contract of vector issue, completion against kill and
// exactly-once completion, asserted at the ports of ojv_lsu
`include "ojv_defs.vh"

module ojv_lsu_chk (
    input wire        clk,
    input wire        rst_n,
    input wire        s_disp_valid,
    input wire        s_disp_ready,
    input wire [ 5:0] s_disp_tag,
    input wire        s_disp_store,
    input wire [ 1:0] s_disp_mop,
    input wire [ 4:0] s_disp_umop,
    input wire [ 2:0] s_disp_nf,
    input wire [ 2:0] s_disp_width,
    input wire        s_disp_vm,
    input wire [ 7:0] s_disp_vtype,
    input wire        s_disp_vill,
    input wire [ 9:0] s_disp_vl,
    input wire [ 9:0] s_disp_vstart,
    input wire [ 6:0] s_disp_vd,
    input wire [ 6:0] s_disp_vs2,
    input wire [ 6:0] s_disp_vmask,
    input wire [ 6:0] s_disp_vdold,
    input wire        s_commit_valid,
    input wire [ 5:0] s_commit_tag,
    input wire        s_kill_valid,
    input wire [ 5:0] s_kill_tag,
    input wire        m_cpl_valid,
    input wire [ 5:0] m_cpl_tag,

    // Internal: kill broadcast, ops to ord and the completion offers
    input wire                 kill_valid,
    input wire [         63:0] kill_mask,
    input wire                 op_valid,
    input wire                 op_ready,
    input wire [`OJV_OP_W-1:0] op_rec,
    input wire                 dcpl_valid,
    input wire                 dcpl_ready,
    input wire [          5:0] dcpl_tag,
    input wire                 ocpl_valid,
    input wire                 ocpl_ready,
    input wire [          5:0] ocpl_tag,
    input wire                 wcpl_valid,
    input wire                 wcpl_ready,
    input wire [          5:0] wcpl_tag
);

  localparam int NUM_TAGS = 64;
  localparam int NUM_PREGS = 128;

  typedef bit [NUM_PREGS-1:0] regset_t;

  // Ops in the LSU by tag. Reads and writes end at completion, the old group
  // of a load at its commit.
  bit live[NUM_TAGS];
  int age[NUM_TAGS];
  regset_t reads[NUM_TAGS];
  regset_t writes[NUM_TAGS];
  regset_t keeps[NUM_TAGS];
  int accepted = 0;
  longint unsigned cycle = 0;
  longint unsigned accepted_at[NUM_TAGS];

  function automatic regset_t span(int first, int count);
    regset_t set = '0;
    for (int r = first; r < first + count && r < NUM_PREGS; r++) set[r] = 1'b1;
    return set;
  endfunction

  function automatic int lowest(regset_t set);
    for (int r = 0; r < NUM_PREGS; r++) if (set[r]) return r;
    return -1;
  endfunction

  // Decode of the dispatch fields: legality, register groups and evl
  function automatic void decode(output bit used, output regset_t rd, output regset_t wr,
                                 output regset_t keep);
    int wbytes, sew_bytes, lmul8, emul8, iemul8, fields, rpf, irpf, group, evl;
    bit ok = 1;
    bit indexed = s_disp_mop == 2'd1 || s_disp_mop == 2'd3;
    rd = '0;
    wr = '0;
    keep = '0;
    fields = int'(s_disp_nf) + 1;
    irpf = 1;
    case (s_disp_width)
      3'd0: wbytes = 1;
      3'd5: wbytes = 2;
      3'd6: wbytes = 4;
      3'd7: wbytes = 8;
      default: begin
        wbytes = 1;
        ok = 0;
      end
    endcase

    if (s_disp_mop == 2'd0 && s_disp_umop == 5'd8) begin
      if (!(fields inside {1, 2, 4, 8}) || !s_disp_vm) ok = 0;
      rpf = fields;
      group = fields;
      evl = fields * 64 / wbytes;
    end else if (s_disp_mop == 2'd0 && s_disp_umop == 5'd11) begin
      if (fields != 1 || !s_disp_vm) ok = 0;
      rpf = 1;
      group = 1;
      evl = (int'(s_disp_vl) + 7) / 8;
    end else begin
      if (s_disp_mop == 2'd0 && !(s_disp_umop == 5'd0 || (s_disp_umop == 5'd16 && !s_disp_store)))
        ok = 0;
      if (s_disp_vill || s_disp_vtype[5] || s_disp_vtype[2:0] == 3'd4) ok = 0;
      sew_bytes = 1 << s_disp_vtype[4:3];
      lmul8 = s_disp_vtype[2] ? (8 >> (8 - int'(s_disp_vtype[2:0]))) : (8 << s_disp_vtype[2:0]);
      if (lmul8 == 0) lmul8 = 1;
      if (indexed) begin
        emul8  = lmul8;
        iemul8 = wbytes * lmul8 / sew_bytes;
        if (wbytes * lmul8 < sew_bytes || iemul8 > 64) ok = 0;
        irpf = (iemul8 > 8) ? iemul8 / 8 : 1;
      end else begin
        emul8 = wbytes * lmul8 / sew_bytes;
        if (wbytes * lmul8 < sew_bytes) ok = 0;
      end
      if (emul8 > 64 || emul8 * fields > 64) ok = 0;
      rpf = (emul8 > 8) ? emul8 / 8 : 1;
      group = rpf * fields;
      evl = int'(s_disp_vl);
    end
    if (int'(s_disp_vd) % rpf != 0 || int'(s_disp_vd) + group > NUM_PREGS) ok = 0;
    if (indexed && (int'(s_disp_vs2) % irpf != 0 || int'(s_disp_vs2) + irpf > NUM_PREGS)) ok = 0;

    // Illegal ops and no-ops complete at once and touch no register
    used = ok && evl != 0 && int'(s_disp_vstart) < evl;
    if (!used) return;
    if (!s_disp_vm) rd[s_disp_vmask] = 1'b1;
    if (indexed) rd |= span(int'(s_disp_vs2), irpf);
    if (s_disp_store) rd |= span(int'(s_disp_vd), group);
    else begin
      wr = span(int'(s_disp_vd), group);
      keep = span(int'(s_disp_vdold), group);
      // A trapping indexed load restores its destination from the old group
      if (indexed) rd |= keep & ~wr;
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (live[t]) live[t] = 0;
    end else begin
      cycle++;

      // A completion names an op held at the start of this cycle. One in the
      // cycle of its kill passes, because the kill is applied below, and one
      // after the kill fails. An op never completes in the cycle after its
      // dispatch, which catches a late completion of a tag reused at once.
      if (m_cpl_valid) begin
        assert (live[m_cpl_tag] && cycle - accepted_at[m_cpl_tag] >= 2)
        else
          $error(
              "completion of tag %0d, which is not held or was removed by an earlier kill",
              m_cpl_tag
          );
      end

      // Commit ends the op; completion ends its reads and writes
      if (s_commit_valid) live[s_commit_tag] = 0;
      if (m_cpl_valid && live[m_cpl_tag]) begin
        reads[m_cpl_tag]  = '0;
        writes[m_cpl_tag] = '0;
      end

      // New op against every op still in the LSU
      if (s_disp_valid && s_disp_ready) begin
        bit used;
        regset_t rd, wr, keep;
        decode(used, rd, wr, keep);
        if (used) begin
          for (int t = 0; t < NUM_TAGS; t++) begin
            if (!live[t]) continue;
            assert ((rd & writes[t]) == '0)
            else
              $error(
                  "register contract: tag %0d reads p%0d before the load of tag %0d has written it",
                  s_disp_tag,
                  lowest(
                      rd & writes[t]
                  ),
                  t
              );
            assert ((wr & writes[t]) == '0)
            else
              $error(
                  "register contract: loads of tags %0d and %0d both write p%0d",
                  t,
                  s_disp_tag,
                  lowest(
                      wr & writes[t]
                  )
              );
            assert ((wr & reads[t]) == '0)
            else
              $error(
                  "register contract: load tag %0d writes p%0d, which tag %0d has not read yet",
                  s_disp_tag,
                  lowest(
                      wr & reads[t]
                  ),
                  t
              );
            assert ((wr & keeps[t]) == '0)
            else
              $error(
                  "register contract: load tag %0d writes p%0d, the old group of uncommitted tag %0d",
                  s_disp_tag,
                  lowest(
                      wr & keeps[t]
                  ),
                  t
              );
          end
        end
        live[s_disp_tag] = 1;
        age[s_disp_tag] = accepted++;
        accepted_at[s_disp_tag] = cycle;
        reads[s_disp_tag] = rd;
        writes[s_disp_tag] = wr;
        keeps[s_disp_tag] = keep;
      end

      // Kill removes the op and every op accepted after it, this cycle's included
      if (s_kill_valid && live[s_kill_tag]) begin
        automatic int from = age[s_kill_tag];
        for (int t = 0; t < NUM_TAGS; t++) if (live[t] && age[t] >= from) live[t] = 0;
      end
    end
  end

  // Exactly-once completion. A tag is held from the cycle after its
  // acceptance until its commit, or until the cycle after the kill that
  // removes it, so a completion in the kill cycle itself is allowed. We also
  // note which unit owns its completion and whether that unit's offer has
  // been granted.
  bit cpl_held[NUM_TAGS];
  bit cpl_seen[NUM_TAGS];
  bit cpl_left[NUM_TAGS];
  bit cpl_ord[NUM_TAGS];
  bit cpl_wb[NUM_TAGS];
  bit cpl_granted[NUM_TAGS];
  bit [NUM_TAGS-1:0] cpl_killed;
  bit cpl_kill_hit;
  bit cpl_kill_push;
  int cpl_age[NUM_TAGS];
  int cpl_count;

  wire disp_fire = s_disp_valid && s_disp_ready;
  wire [5:0] op_tag = op_rec[`OJV_OP_TAG];
  wire op_fire = op_valid && op_ready;
  wire dcpl_fire = dcpl_valid && dcpl_ready;
  wire ocpl_fire = ocpl_valid && ocpl_ready;
  wire wcpl_fire = wcpl_valid && wcpl_ready;
  wire grant = dcpl_fire || ocpl_fire || wcpl_fire;
  wire [5:0] grant_tag = dcpl_fire ? dcpl_tag : (ocpl_fire ? ocpl_tag : wcpl_tag);

  always_comb begin
    // A kill may name the op accepted in its own cycle, which removes it alone
    cpl_kill_push = s_kill_valid && disp_fire && s_disp_tag == s_kill_tag;
    cpl_kill_hit = cpl_kill_push || (s_kill_valid && cpl_held[s_kill_tag]);
    for (int t = 0; t < NUM_TAGS; t++) begin
      cpl_killed[t] = cpl_kill_hit && (disp_fire && s_disp_tag == 6'(t) ||
                                       !cpl_kill_push && cpl_held[t] &&
                                       cpl_age[t] >= cpl_age[s_kill_tag]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cpl_held <= '{default: 0};
      cpl_seen <= '{default: 0};
      cpl_ord  <= '{default: 0};
      cpl_wb   <= '{default: 0};
      cpl_count <= 0;
    end else begin
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (op_fire && op_tag == 6'(t)) begin
          cpl_left[t] <= 1'b1;
          cpl_ord[t]  <= op_rec[`OJV_OP_STORE];
          cpl_wb[t]   <= !op_rec[`OJV_OP_STORE];
        end
        if (dcpl_fire && dcpl_tag == 6'(t)) cpl_left[t] <= 1'b1;
        if (grant && grant_tag == 6'(t)) cpl_granted[t] <= 1'b1;
        if (m_cpl_valid && m_cpl_tag == 6'(t)) cpl_seen[t] <= 1'b1;
        if ((s_commit_valid && s_commit_tag == 6'(t)) || cpl_killed[t]) begin
          cpl_held[t] <= 1'b0;
          cpl_ord[t]  <= 1'b0;
          cpl_wb[t]   <= 1'b0;
        end

        // A tag may be dispatched again in the cycle of its commit
        if (disp_fire && s_disp_tag == 6'(t)) begin
          cpl_held[t]    <= !cpl_killed[t];
          cpl_seen[t]    <= 1'b0;
          cpl_left[t]    <= 1'b0;
          cpl_ord[t]     <= 1'b0;
          cpl_wb[t]      <= 1'b0;
          cpl_granted[t] <= 1'b0;
          cpl_age[t]     <= cpl_count;
        end
      end
      if (disp_fire) cpl_count <= cpl_count + 1;
    end
  end

  // A completion only for a held tag that has had none, so never two and
  // never after the kill cycle
  a_cpl_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_cpl_valid |-> cpl_held[m_cpl_tag]);

  a_cpl_once :
  assert property (@(posedge clk) disable iff (!rst_n) m_cpl_valid |-> !cpl_seen[m_cpl_tag]);

  // disp broadcasts the killed tags one cycle after the kill
  a_kill_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      kill_valid == $past(cpl_kill_hit) && kill_mask == $past(cpl_killed));

  // disp hands each op on once, to ord or to its own completion
  a_handoff_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_fire |-> cpl_held[op_tag] && !cpl_left[op_tag]);

  a_disp_cpl_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      dcpl_valid |-> cpl_held[dcpl_tag] && !cpl_left[dcpl_tag]);

  // ord offers only stores it holds, wb only loads, each once; a killed
  // offer may stay up while kill_valid names it
  a_ord_offer :
  assert property (@(posedge clk) disable iff (!rst_n)
      ocpl_valid |-> (cpl_held[ocpl_tag] && cpl_ord[ocpl_tag] && !cpl_granted[ocpl_tag]) ||
      (kill_valid && kill_mask[ocpl_tag]));

  a_wb_offer :
  assert property (@(posedge clk) disable iff (!rst_n)
      wcpl_valid |-> (cpl_held[wcpl_tag] && cpl_wb[wcpl_tag] && !cpl_granted[wcpl_tag]) ||
      (kill_valid && kill_mask[wcpl_tag]));

  // A grant reaches the output in the next cycle unless a kill removes it
  a_grant_out :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant && cpl_held[grant_tag] && !cpl_killed[grant_tag] ##1 !cpl_killed[$past(grant_tag)] |->
      m_cpl_valid && m_cpl_tag == $past(grant_tag));

endmodule

bind ojv_lsu ojv_lsu_chk u_ojv_lsu_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_disp_valid  (s_disp_valid),
    .s_disp_ready  (s_disp_ready),
    .s_disp_tag    (s_disp_tag),
    .s_disp_store  (s_disp_store),
    .s_disp_mop    (s_disp_mop),
    .s_disp_umop   (s_disp_umop),
    .s_disp_nf     (s_disp_nf),
    .s_disp_width  (s_disp_width),
    .s_disp_vm     (s_disp_vm),
    .s_disp_vtype  (s_disp_vtype),
    .s_disp_vill   (s_disp_vill),
    .s_disp_vl     (s_disp_vl),
    .s_disp_vstart (s_disp_vstart),
    .s_disp_vd     (s_disp_vd),
    .s_disp_vs2    (s_disp_vs2),
    .s_disp_vmask  (s_disp_vmask),
    .s_disp_vdold  (s_disp_vdold),
    .s_commit_valid(s_commit_valid),
    .s_commit_tag  (s_commit_tag),
    .s_kill_valid  (s_kill_valid),
    .s_kill_tag    (s_kill_tag),
    .m_cpl_valid   (m_cpl_valid),
    .m_cpl_tag     (m_cpl_tag),
    .kill_valid    (kill_valid),
    .kill_mask     (kill_mask),
    .op_valid      (op_valid),
    .op_ready      (op_ready),
    .op_rec        (op_rec),
    .dcpl_valid    (dcpl_valid),
    .dcpl_ready    (dcpl_ready),
    .dcpl_tag      (dcpl_tag),
    .ocpl_valid    (ocpl_valid),
    .ocpl_ready    (ocpl_ready),
    .ocpl_tag      (ocpl_tag),
    .wcpl_valid    (wcpl_valid),
    .wcpl_ready    (wcpl_ready),
    .wcpl_tag      (wcpl_tag)
);
