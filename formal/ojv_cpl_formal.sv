// Formal harness: dispatch, the completion arbiter and the offers of ord and wb
//
// We build ojv_disp and ojv_cpl_arb as ojv_lsu wires them and leave ord's and
// wb's completion offers free, limited only by their contracts. The harness
// keeps its own model of the tags (held, program order, which unit owns the
// completion) and checks every completion against it. Define CHECK_ONCE for
// the exactly-once properties.
`include "ojv_defs.vh"

module ojv_cpl_formal #(
    parameter VLEN        = 128,
    parameter QUEUE_DEPTH = 4
) (
    input wire clk,

    input wire                   s_disp_valid,
    input wire [ `OJV_TAG_W-1:0] s_disp_tag,
    input wire                   s_disp_store,
    input wire [            2:0] s_disp_width,
    input wire                   s_disp_vill,
    input wire [            1:0] s_disp_vl_low,
    input wire [            1:0] s_disp_vstart_low,
    input wire [            3:0] s_disp_vd_low,

    input wire                  commit_valid,
    input wire [`OJV_TAG_W-1:0] commit_tag,
    input wire                  kill_in_valid,
    input wire [`OJV_TAG_W-1:0] kill_in_tag,

    input wire op_ready,

    input wire                    ocpl_valid,
    input wire [  `OJV_TAG_W-1:0] ocpl_tag,
    input wire                    ocpl_trap,
    input wire [`OJV_CAUSE_W-1:0] ocpl_cause,
    input wire [ `OJV_ELEM_W-1:0] ocpl_vstart,

    input wire                    wcpl_valid,
    input wire [  `OJV_TAG_W-1:0] wcpl_tag,
    input wire                    wcpl_trap,
    input wire [`OJV_CAUSE_W-1:0] wcpl_cause,
    input wire [ `OJV_ELEM_W-1:0] wcpl_vstart,
    input wire                    wcpl_vl_valid,
    input wire [ `OJV_ELEM_W-1:0] wcpl_vl
);

  localparam T_W = `OJV_TAG_W;
  localparam NUM_TAGS = `OJV_NUM_TAGS;
  localparam ELEM_W = `OJV_ELEM_W;
  localparam PREG_W = `OJV_PREG_W;
  localparam VA_W = `OJV_VA_W;
  localparam CAUSE_W = `OJV_CAUSE_W;
  localparam RAW_W = T_W + `OJV_SEQ_W + 1 + 2 + 5 + 3 + 3 + 1 + 8 + 1 + 2 * ELEM_W + 2 * VA_W +
      4 * PREG_W;
  localparam REC_W = T_W + 1 + CAUSE_W + ELEM_W + 1 + ELEM_W;
  localparam CNT_W = 3;

  // Reset in the first cycle only
  reg started_reg = 1'b0;
  always @(posedge clk) started_reg <= 1'b1;
  wire                    rst_n = started_reg;

  // Unit-stride ops with SEW 8 and LMUL 1. The width, vill, the register
  // alignment and the element counts still take every route out of decode:
  // illegal, no-op, and load or store with work.
  wire [      ELEM_W-1:0] s_disp_vl = {{(ELEM_W - 2) {1'b0}}, s_disp_vl_low};
  wire [      ELEM_W-1:0] s_disp_vstart = {{(ELEM_W - 2) {1'b0}}, s_disp_vstart_low};
  wire [      PREG_W-1:0] s_disp_vd = {{(PREG_W - 4) {1'b0}}, s_disp_vd_low};

  // Design under test
  wire                    s_disp_ready;
  wire                    kill_valid;
  wire [    NUM_TAGS-1:0] kill_mask;
  wire [    NUM_TAGS-1:0] kill_now;
  wire                    op_valid;
  wire [  `OJV_OP_W-1:0]  op_rec;
  wire                    dcpl_valid;
  wire                    dcpl_ready;
  wire [         T_W-1:0] dcpl_tag;
  wire                    dcpl_trap;
  wire [     CAUSE_W-1:0] dcpl_cause;
  wire [      ELEM_W-1:0] dcpl_vstart;
  wire                    ocpl_ready;
  wire                    wcpl_ready;
  wire                    disp_idle;
  wire                    m_cpl_valid;
  wire [         T_W-1:0] m_cpl_tag;
  wire                    m_cpl_trap;
  wire [     CAUSE_W-1:0] m_cpl_cause;
  wire [      ELEM_W-1:0] m_cpl_vstart;
  wire                    m_cpl_vl_valid;
  wire [      ELEM_W-1:0] m_cpl_vl;

  ojv_disp #(
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .VLEN       (VLEN)
  ) u_disp (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_disp_valid (s_disp_valid),
      .s_disp_ready (s_disp_ready),
      .s_disp_tag   (s_disp_tag),
      .s_disp_store (s_disp_store),
      .s_disp_mop   (`OJV_MOP_UNIT),
      .s_disp_umop  (`OJV_UMOP_RAW_UNIT),
      .s_disp_nf    (3'd0),
      .s_disp_width (s_disp_width),
      .s_disp_vm    (1'b1),
      .s_disp_vtype (8'd0),
      .s_disp_vill  (s_disp_vill),
      .s_disp_vl    (s_disp_vl),
      .s_disp_vstart(s_disp_vstart),
      .s_disp_base  ({VA_W{1'b0}}),
      .s_disp_stride({VA_W{1'b0}}),
      .s_disp_vd    (s_disp_vd),
      .s_disp_vs2   ({PREG_W{1'b0}}),
      .s_disp_vmask ({PREG_W{1'b0}}),
      .s_disp_vdold ({PREG_W{1'b0}}),
      .commit_valid (commit_valid),
      .commit_tag   (commit_tag),
      .kill_in_valid(kill_in_valid),
      .kill_in_tag  (kill_in_tag),
      .kill_valid   (kill_valid),
      .kill_mask    (kill_mask),
      .kill_now     (kill_now),
      .op_valid     (op_valid),
      .op_ready     (op_ready),
      .op_rec       (op_rec),
      .cpl_valid    (dcpl_valid),
      .cpl_ready    (dcpl_ready),
      .cpl_tag      (dcpl_tag),
      .cpl_trap     (dcpl_trap),
      .cpl_cause    (dcpl_cause),
      .cpl_vstart   (dcpl_vstart),
      .idle         (disp_idle)
  );

  ojv_cpl_arb u_cpl_arb (
      .clk           (clk),
      .rst_n         (rst_n),
      .kill_valid    (kill_valid),
      .kill_mask     (kill_mask),
      .kill_now      (kill_now),
      .a_valid       (dcpl_valid),
      .a_ready       (dcpl_ready),
      .a_tag         (dcpl_tag),
      .a_trap        (dcpl_trap),
      .a_cause       (dcpl_cause),
      .a_vstart      (dcpl_vstart),
      .a_vl_valid    (1'b0),
      .a_vl          ({ELEM_W{1'b0}}),
      .b_valid       (ocpl_valid),
      .b_ready       (ocpl_ready),
      .b_tag         (ocpl_tag),
      .b_trap        (ocpl_trap),
      .b_cause       (ocpl_cause),
      .b_vstart      (ocpl_vstart),
      .b_vl_valid    (1'b0),
      .b_vl          ({ELEM_W{1'b0}}),
      .c_valid       (wcpl_valid),
      .c_ready       (wcpl_ready),
      .c_tag         (wcpl_tag),
      .c_trap        (wcpl_trap),
      .c_cause       (wcpl_cause),
      .c_vstart      (wcpl_vstart),
      .c_vl_valid    (wcpl_vl_valid),
      .c_vl          (wcpl_vl),
      .m_cpl_valid   (m_cpl_valid),
      .m_cpl_tag     (m_cpl_tag),
      .m_cpl_trap    (m_cpl_trap),
      .m_cpl_cause   (m_cpl_cause),
      .m_cpl_vstart  (m_cpl_vstart),
      .m_cpl_vl_valid(m_cpl_vl_valid),
      .m_cpl_vl      (m_cpl_vl)
  );

  // Events
  wire           disp_fire = s_disp_valid && s_disp_ready;
  wire           op_fire = op_valid && op_ready;
  wire [T_W-1:0] op_tag = op_rec[T_W-1:0];
  wire           op_store = op_rec[`OJV_OP_STORE];
  wire           dcpl_fire = dcpl_valid && dcpl_ready;
  wire           ocpl_fire = ocpl_valid && ocpl_ready;
  wire           wcpl_fire = wcpl_valid && wcpl_ready;

  // Tag model: held from the cycle after acceptance to commit or to the
  // cycle after the kill, so a completion in the kill cycle itself passes
  reg  [NUM_TAGS-1:0] held_reg;
  reg  [NUM_TAGS-1:0] done_reg;
  reg  [NUM_TAGS-1:0] older_reg  [0:NUM_TAGS-1];
  reg  [NUM_TAGS-1:0] ord_own_reg;
  reg  [NUM_TAGS-1:0] wb_own_reg;
  reg  [NUM_TAGS-1:0] offered_reg;
  reg  [NUM_TAGS-1:0] committed_reg;
  reg                 killed_valid_reg;
  reg  [NUM_TAGS-1:0] killed_reg;

  // Kill of a held tag: that tag, every younger held tag and a tag accepted
  // in the same cycle. A kill that names the tag accepted in its own cycle
  // removes that op alone, because every held op is older.
  wire                kill_push = kill_in_valid && disp_fire && s_disp_tag == kill_in_tag;
  wire                kill_hit = kill_push || (kill_in_valid && held_reg[kill_in_tag]);
  reg  [NUM_TAGS-1:0] kill_set;

  integer t;
  integer j;

  always @* begin
    for (t = 0; t < NUM_TAGS; t = t + 1) begin
      kill_set[t] = kill_hit && ((disp_fire && s_disp_tag == t) || (!kill_push &&
          ((t == kill_in_tag) || (held_reg[t] && older_reg[kill_in_tag][t]))));
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      held_reg         <= {NUM_TAGS{1'b0}};
      done_reg         <= {NUM_TAGS{1'b0}};
      ord_own_reg      <= {NUM_TAGS{1'b0}};
      wb_own_reg       <= {NUM_TAGS{1'b0}};
      offered_reg      <= {NUM_TAGS{1'b0}};
      committed_reg    <= {NUM_TAGS{1'b0}};
      killed_valid_reg <= 1'b0;
      killed_reg       <= {NUM_TAGS{1'b0}};
      for (t = 0; t < NUM_TAGS; t = t + 1) begin
        older_reg[t] <= {NUM_TAGS{1'b0}};
      end
    end else begin
      killed_valid_reg <= kill_hit;
      killed_reg       <= kill_set;
      for (t = 0; t < NUM_TAGS; t = t + 1) begin
        if (op_fire && op_tag == t) begin
          ord_own_reg[t] <= op_store;
          wb_own_reg[t]  <= !op_store;
        end
        if ((ocpl_fire && ocpl_tag == t) || (wcpl_fire && wcpl_tag == t)) begin
          offered_reg[t] <= 1'b1;
        end
        if (m_cpl_valid && m_cpl_tag == t) done_reg[t] <= 1'b1;
        if (commit_valid && commit_tag == t) committed_reg[t] <= 1'b1;
        if ((commit_valid && commit_tag == t) || kill_set[t]) begin
          held_reg[t]    <= 1'b0;
          ord_own_reg[t] <= 1'b0;
          wb_own_reg[t]  <= 1'b0;
        end

        // A tag may be dispatched again in the cycle of its commit
        if (disp_fire && s_disp_tag == t) begin
          held_reg[t]      <= !kill_set[t];
          done_reg[t]      <= 1'b0;
          ord_own_reg[t]   <= 1'b0;
          wb_own_reg[t]    <= 1'b0;
          offered_reg[t]   <= 1'b0;
          committed_reg[t] <= 1'b0;
          older_reg[t]     <= {NUM_TAGS{1'b0}};
          for (j = 0; j < NUM_TAGS; j = j + 1) begin
            older_reg[j][t] <= held_reg[j] && !(commit_valid && commit_tag == j);
          end
        end
      end
    end
  end

  // Environment
  reg [NUM_TAGS-1:0] older_held;
  always @* begin
    for (t = 0; t < NUM_TAGS; t = t + 1) begin
      older_held[t] = held_reg[t] && older_reg[t][commit_tag];
    end
  end

  always @* begin
    if (rst_n) begin
      // A tag is dispatched again only once committed or killed
      if (s_disp_valid) assume (!held_reg[s_disp_tag] || (commit_valid && commit_tag == s_disp_tag));
`ifdef LATE_REUSE
      // Diagnostic only: no reuse of a tag in the cycle of its commit
      if (s_disp_valid && commit_valid) assume (s_disp_tag != commit_tag);
`endif

      // A kill never names a committed tag. Once a tag is dispatched again,
      // a kill of it names the new op.
      if (kill_in_valid && !kill_push) assume (!committed_reg[kill_in_tag]);

      // Commit in program order, after completion, never of a tag killed in
      // the same cycle
      if (commit_valid) begin
        assume (held_reg[commit_tag] && done_reg[commit_tag]);
        assume (older_held == {NUM_TAGS{1'b0}});
        assume (!kill_set[commit_tag]);
      end

      // ord offers only for a store it holds, wb only for a load; each offer
      // is taken once. A killed offer may stay up in the cycle of kill_valid.
      if (ocpl_valid) begin
        assume ((held_reg[ocpl_tag] && ord_own_reg[ocpl_tag] && !offered_reg[ocpl_tag]) ||
                (killed_valid_reg && killed_reg[ocpl_tag]));
      end
      if (wcpl_valid) begin
        assume ((held_reg[wcpl_tag] && wb_own_reg[wcpl_tag] && !offered_reg[wcpl_tag]) ||
                (killed_valid_reg && killed_reg[wcpl_tag]));
      end
    end else begin
      assume (!s_disp_valid && !commit_valid && !kill_in_valid && !ocpl_valid && !wcpl_valid);
    end
  end

  // Where each held op without a completion is: a queue entry, the decode
  // stage, ord or wb before their offer is taken, or the output register
  reg [CNT_W-1:0] place_count[0:NUM_TAGS-1];
  integer q;
  always @* begin
    for (t = 0; t < NUM_TAGS; t = t + 1) begin
      place_count[t] = {CNT_W{1'b0}};
      for (q = 0; q < QUEUE_DEPTH; q = q + 1) begin
        place_count[t] = place_count[t] + {{(CNT_W - 1) {1'b0}},
            (u_disp.q_valid_reg[q] && u_disp.queue_reg[q][RAW_W-1-:T_W] == t)};
      end
      place_count[t] = place_count[t] + {{(CNT_W - 1) {1'b0}},
          (u_disp.out_valid_reg && u_disp.out_rec_reg[T_W-1:0] == t)};
      place_count[t] = place_count[t] + {{(CNT_W - 1) {1'b0}},
          ((ord_own_reg[t] || wb_own_reg[t]) && !offered_reg[t])};
      place_count[t] = place_count[t] + {{(CNT_W - 1) {1'b0}},
          (u_cpl_arb.out_valid_reg && u_cpl_arb.out_rec_reg[REC_W-1-:T_W] == t)};
    end
  end

  // A grant reaches the output in the next cycle unless a kill removes it
  reg          grant_reg;
  reg [T_W-1:0] grant_tag_reg;
  reg          grant_killed_reg;
  wire         grant = dcpl_fire || ocpl_fire || wcpl_fire;
  wire [T_W-1:0] grant_tag = dcpl_fire ? dcpl_tag : (ocpl_fire ? ocpl_tag : wcpl_tag);
  always @(posedge clk) begin
    grant_reg        <= rst_n && grant && held_reg[grant_tag];
    grant_tag_reg    <= grant_tag;
    grant_killed_reg <= kill_set[grant_tag];
  end

  // Properties
  always @* begin
    if (rst_n) begin
`ifdef CHECK_ONCE
      // A completion only for a held tag without one, so never two and never
      // after the kill cycle
      if (m_cpl_valid) begin
        assert (held_reg[m_cpl_tag]);
        assert (!done_reg[m_cpl_tag]);
      end

      // disp broadcasts exactly the kill set of the tag model
      assert (kill_valid == killed_valid_reg);
      assert (kill_mask == killed_reg);

      // disp hands each op on once, to ord or to its own completion
      if (op_fire) assert (held_reg[op_tag] && !ord_own_reg[op_tag] && !wb_own_reg[op_tag]);
      if (dcpl_valid) assert (held_reg[dcpl_tag] && !ord_own_reg[dcpl_tag] && !wb_own_reg[dcpl_tag]);
      assert (!(op_valid && dcpl_valid));

      // Nothing is lost: every held op without a completion is in one place
      for (t = 0; t < NUM_TAGS; t = t + 1) begin
        if (held_reg[t] && !done_reg[t]) assert (place_count[t] == 3'd1);
      end
      if (grant_reg && !grant_killed_reg && !kill_set[grant_tag_reg]) begin
        assert (m_cpl_valid && m_cpl_tag == grant_tag_reg);
      end
`endif
    end
  end

endmodule
