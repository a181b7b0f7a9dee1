// Generation of every store line item, from the pass take in the AGU to st
`include "ojv_defs.vh"

module ojv_sl_gen_chk #(
    parameter NUM_OPS = 8
) (
    input wire clk,
    input wire rst_n,

    input wire                     kill_valid,
    input wire [      NUM_OPS-1:0] kill_ent,
    input wire [`OJV_NUM_TAGS-1:0] kill_mask,

    input wire                       st_alloc_valid,
    input wire [$clog2(NUM_OPS)-1:0] st_alloc_ent,

    // Pass take
    input wire [$clog2(NUM_OPS)-1:0] nxt_ent,
    input wire [                1:0] nxt_pass,
    input wire [     `OJV_TAG_W-1:0] nxt_tag,
    input wire                       nxt_store,
    input wire                       c_nxt_take,
    input wire [                2:0] c_take_id,
    input wire                       e_pass_take,

    // Contiguous walker: its op and its line item register
    input wire                       walk_emit,
    input wire                       walk_fin,
    input wire [                2:0] walk_id,
    input wire [$clog2(NUM_OPS)-1:0] walk_ent,
    input wire [     `OJV_TAG_W-1:0] walk_tag,
    input wire                       walk_store,

    // Piece stream, and the coalescer's beat, skid, ring and output register
    input wire                       ps_valid,
    input wire                       ps_ready,
    input wire [$clog2(NUM_OPS)-1:0] ps_ent,
    input wire [     `OJV_TAG_W-1:0] ps_tag,
    input wire [                1:0] ps_kind,
    input wire                       ps_last,
    input wire                       coal_beat_load,
    input wire                       coal_beat_from_skid,
    input wire                       coal_skid_load,
    input wire                       coal_open,
    input wire [                2:0] coal_tail,
    input wire                       coal_pop,
    input wire [                2:0] coal_head,

    // Line stream
    input wire                       c_lq_valid,
    input wire                       lq_valid,
    input wire                       lq_ready,
    input wire [                1:0] lq_kind,
    input wire [$clog2(NUM_OPS)-1:0] lq_ent,
    input wire [     `OJV_TAG_W-1:0] lq_tag,
    input wire                       lq_check,

    // xlat line input register and line queue
    input wire       xlat_accept,
    input wire       xlat_push,
    input wire [2:0] xlat_tail,
    input wire [2:0] xlat_head,

    // Store lines to st
    input wire                       sl_valid,
    input wire                       sl_ready,
    input wire [$clog2(NUM_OPS)-1:0] sl_ent
);

  localparam ENT_W = $clog2(NUM_OPS);
  localparam GEN_W = 32;

  // The pass an item was made for, with its entry's generation at the take
  typedef struct packed {
    logic                  store;
    logic                  perform;
    logic [ENT_W-1:0]      ent;
    logic [`OJV_TAG_W-1:0] tag;
    logic [GEN_W-1:0]      gen;
  } stamp_t;

  typedef struct packed {
    logic [2:0] id;
    stamp_t     stamp;
  } contig_t;

  function automatic bit killed(stamp_t s);
    return kill_valid && (s.store ? kill_ent[s.ent] : kill_mask[s.tag]);
  endfunction

  function automatic bit same_pass(stamp_t s, logic [ENT_W-1:0] ent, logic [`OJV_TAG_W-1:0] tag,
                                   bit store);
    return s.ent == ent && s.tag == tag && s.store == store;
  endfunction

  // Each entry's generation counts its allocations, as in ojv_st_chk
  logic   [GEN_W-1:0] gen_reg      [NUM_OPS];

  // Passes of the element engine and of the contiguous engine in take order.
  // The pass ID has three bits and can come round again while the walker
  // still holds its pass, when the passes taken behind it are killed, so a
  // contiguous pass leaves the queue only on the walker's last item or a kill.
  stamp_t             elem_q       [      $];
  contig_t            contig_q     [      $];

  // Shadows of the registers that hold items
  stamp_t             walk_out_reg;
  stamp_t             beat_reg;
  stamp_t             skid_reg;
  stamp_t             slot_reg     [      8];
  stamp_t             coal_out_reg;
  stamp_t             xlat_in_reg;
  stamp_t             xlat_slot_reg[      8];

  stamp_t             take_stamp;
  stamp_t             walk_stamp;
  int                 walk_pass;
  stamp_t             ps_stamp;
  stamp_t             lq_stamp;
  stamp_t             sl_stamp;
  int                 elem_head;
  logic               ps_store;
  logic               ps_fire;
  logic               lq_store;
  logic               lq_fire;

  always_comb begin
    take_stamp = '{
        store: nxt_store,
        perform: nxt_pass == `OJV_PASS_PERFORM,
        ent: nxt_ent,
        tag: nxt_tag,
        gen: nxt_store ? gen_reg[nxt_ent] : '0
    };

    // The walker's op is the oldest pass alive under its ID
    walk_pass = -1;
    for (int j = contig_q.size() - 1; j >= 0; j--)
      if (!killed(contig_q[j].stamp) && contig_q[j].id == walk_id) walk_pass = j;
    walk_stamp = walk_pass >= 0 ? contig_q[walk_pass].stamp : '0;

    // A beat belongs to the oldest pass of the element engine that no kill removes now
    elem_head = -1;
    for (int j = elem_q.size() - 1; j >= 0; j--) if (!killed(elem_q[j])) elem_head = j;
    ps_stamp = elem_head >= 0 ? elem_q[elem_head] : '0;
    ps_store = ps_kind == `OJV_ITEM_STORE;
    ps_fire = ps_valid && ps_ready && !(kill_valid && (ps_store ? kill_ent[ps_ent] : kill_mask[ps_tag]));

    lq_stamp = c_lq_valid ? walk_out_reg : coal_out_reg;
    lq_store = (lq_kind == `OJV_ITEM_STORE) || (lq_kind == `OJV_ITEM_STORE_END);
    lq_fire = lq_valid && lq_ready && !(kill_valid && (lq_store ? kill_ent[lq_ent] : kill_mask[lq_tag]));
    sl_stamp = xlat_slot_reg[xlat_head];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      elem_q.delete();
      contig_q.delete();
      for (int e = 0; e < NUM_OPS; e++) gen_reg[e] <= '0;
    end else begin
      if (st_alloc_valid) gen_reg[st_alloc_ent] <= gen_reg[st_alloc_ent] + 1'b1;

      // Element engine passes: a kill removes its passes, a last beat closes the oldest
      for (int j = elem_q.size() - 1; j >= 0; j--) begin
        if (killed(elem_q[j]) || (ps_fire && ps_last && j == elem_head)) elem_q.delete(j);
      end
      if (e_pass_take) elem_q.push_back(take_stamp);

      // Contiguous passes: a kill removes its passes, the walker's last item closes its own
      for (int j = contig_q.size() - 1; j >= 0; j--) begin
        if (killed(contig_q[j].stamp) || (walk_fin && j == walk_pass)) contig_q.delete(j);
      end
      if (c_nxt_take) contig_q.push_back('{id: c_take_id, stamp: take_stamp});
    end

    // The shadows load exactly when the registers they follow load
    if (walk_emit) walk_out_reg <= walk_stamp;
    if (coal_beat_load) beat_reg <= coal_beat_from_skid ? skid_reg : ps_stamp;
    if (coal_skid_load) skid_reg <= ps_stamp;
    if (coal_open) slot_reg[coal_tail] <= beat_reg;
    if (coal_pop) coal_out_reg <= slot_reg[coal_head];
    if (xlat_accept) xlat_in_reg <= lq_stamp;
    if (xlat_push) xlat_slot_reg[xlat_tail] <= xlat_in_reg;
  end

  // The stamps follow the items: the walker's op is the oldest pass alive
  // under its ID, a beat belongs to the oldest pass of the element engine, and an item
  // on the line stream carries the stamp of a pass of its own entry and kind
  a_walk_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n) walk_emit |-> walk_pass >= 0 && same_pass(
      walk_stamp, walk_ent, walk_tag, walk_store
  ))
  else
    $error(
        "sl gen: walker op of entry %0d does not match the pass taken as ID %0d", walk_ent, walk_id
    );
  a_ps_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n) ps_fire |-> elem_head >= 0 && same_pass(
      ps_stamp, ps_ent, ps_tag, ps_store
  ))
  else
    $error("sl gen: piece beat of entry %0d outside the oldest pass of the element engine", ps_ent);
  a_lq_stamped :
  assert property (@(posedge clk) disable iff (!rst_n) lq_fire |-> same_pass(
      lq_stamp, lq_ent, lq_tag, lq_store
  ) && lq_stamp.perform == (lq_store && !lq_check))
  else
    $error("sl gen: line item of entry %0d carries the stamp of entry %0d", lq_ent, lq_stamp.ent);

  // st takes only items made for the perform pass of the store that holds
  // their entry now
  a_sl_stamped :
  assert property (@(posedge clk) disable iff (!rst_n)
    sl_valid && sl_ready |-> sl_stamp.store && sl_stamp.perform && sl_stamp.ent == sl_ent)
  else $error("sl gen: st took an item of entry %0d that no perform pass of it made", sl_ent);
  a_sl_gen_current :
  assert property (@(posedge clk) disable iff (!rst_n)
    sl_valid && sl_ready |-> sl_stamp.gen == gen_reg[sl_ent])
  else
    $error(
        "sl gen: st took an item of entry %0d generation %0d, entry at generation %0d",
        sl_ent,
        sl_stamp.gen,
        gen_reg[sl_ent]
    );

endmodule

bind ojv_lsu ojv_sl_gen_chk #(
    .NUM_OPS(NUM_OPS)
) u_ojv_sl_gen_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .kill_valid         (kill_valid),
    .kill_ent           (kill_ent),
    .kill_mask          (kill_mask),
    .st_alloc_valid     (st_alloc_valid),
    .st_alloc_ent       (st_alloc_ent),
    .nxt_ent            (nxt_ent),
    .nxt_pass           (nxt_pass),
    .nxt_tag            (nxt_rec[`OJV_OP_TAG]),
    .nxt_store          (nxt_rec[`OJV_OP_STORE]),
    .c_nxt_take         (u_agu.c_nxt_take),
    .c_take_id          (u_agu.u_contig.id_reg),
    .e_pass_take        (u_agu.e_pass_take),
    .walk_emit          (u_agu.u_contig.u_walk.emit_line | u_agu.u_contig.u_walk.emit_end),
    .walk_fin           (u_agu.u_contig.u_walk.walk_fin),
    .walk_id            (u_agu.u_contig.u_walk.walk_id_reg),
    .walk_ent           (u_agu.u_contig.u_walk.walk_ent_reg),
    .walk_tag           (u_agu.u_contig.u_walk.walk_tag_reg),
    .walk_store         (u_agu.u_contig.u_walk.walk_store_reg),
    .ps_valid           (u_agu.ps_valid),
    .ps_ready           (u_agu.ps_ready),
    .ps_ent             (u_agu.ps_ent),
    .ps_tag             (u_agu.ps_tag),
    .ps_kind            (u_agu.ps_kind),
    .ps_last            (u_agu.ps_last),
    .coal_beat_load     (u_agu.u_coal.beat_load),
    .coal_beat_from_skid(u_agu.u_coal.skid_valid_reg & ~u_agu.u_coal.skid_killed),
    .coal_skid_load     (u_agu.u_coal.in_fire),
    .coal_open          (u_agu.u_coal.opened | u_agu.u_coal.end_alloc),
    .coal_tail          (u_agu.u_coal.tail_reg[2:0]),
    .coal_pop           (u_agu.u_coal.pop),
    .coal_head          (u_agu.u_coal.head_reg[2:0]),
    .c_lq_valid         (u_agu.c_lq_valid),
    .lq_valid           (lq_valid),
    .lq_ready           (lq_ready),
    .lq_kind            (lq_kind),
    .lq_ent             (lq_ent),
    .lq_tag             (lq_tag),
    .lq_check           (lq_check),
    .xlat_accept        (u_xlat.accept_line),
    .xlat_push          (u_xlat.line_push),
    .xlat_tail          (u_xlat.u_rel.line_tail),
    .xlat_head          (u_xlat.u_rel.line_head),
    .sl_valid           (sl_valid),
    .sl_ready           (sl_ready),
    .sl_ent             (sl_ent)
);
