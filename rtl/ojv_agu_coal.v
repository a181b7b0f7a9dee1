// Line coalescer of the AGU element engine
//
// We take up to four pieces a cycle and place each in an open line slot, so a
// line item is built in place and leaves when its slot closes. Slots form a
// ring of eight: closed slots wait at the head for the output register, open
// slots (one for runs, up to four in an unordered indexed window) follow, and
// a cycle opens at most one new slot, so a beat that needs two new lines takes
// two cycles.

`include "ojv_defs.vh"
module ojv_agu_coal #(
    parameter VLEN    = 512,
    parameter NUM_OPS = 8
) (
    input wire clk,
    input wire rst_n,

    // Kill
    input wire                     kill_valid,
    input wire [      NUM_OPS-1:0] kill_ent,
    input wire [`OJV_NUM_TAGS-1:0] kill_mask,

    // Piece stream from the element engine
    input  wire                                    ps_valid,
    output wire                                    ps_ready,
    input  wire [             $clog2(NUM_OPS)-1:0] ps_ent,
    input  wire [                  `OJV_TAG_W-1:0] ps_tag,
    input  wire [                             1:0] ps_kind,
    input  wire                                    ps_fof,
    input  wire                                    ps_ord,
    input  wire                                    ps_window,
    input  wire                                    ps_check,
    input  wire [                 `OJV_PREG_W-1:0] ps_reg,
    input  wire                                    ps_last,
    input  wire [                             3:0] ps_pvalid,
    input  wire [4*(`OJV_VA_W-$clog2(VLEN/8))-1:0] ps_line,
    input  wire [                 4*`OJV_PC_W-1:0] ps_piece,

    // Line stream
    output wire                       lq_valid,
    input  wire                       lq_ready,
    output wire [                1:0] lq_kind,
    output wire                       lq_last,
    output wire [$clog2(NUM_OPS)-1:0] lq_ent,
    output wire [     `OJV_TAG_W-1:0] lq_tag,
    output wire                       lq_fof,
    output wire [      `OJV_VA_W-1:0] lq_va,
    output wire [         VLEN/8-1:0] lq_bmask,
    output wire [    `OJV_ELEM_W-1:0] lq_elem,
    output wire [    `OJV_PREG_W-1:0] lq_reg,
    output wire                       lq_list,
    output wire                       lq_ord,
    output wire                       lq_check,
    output wire [     `OJV_PCS_W-1:0] lq_pieces,

    // Items of a pass are still held
    output wire busy
);

  localparam VLENB = VLEN / 8;
  localparam LOGB = $clog2(VLENB);
  localparam LINE_W = `OJV_VA_W - LOGB;
  localparam ENT_W = $clog2(NUM_OPS);
  localparam TAG_W = `OJV_TAG_W;
  localparam PREG_W = `OJV_PREG_W;
  localparam ELEM_W = `OJV_ELEM_W;
  localparam PC_W = `OJV_PC_W;
  localparam PCS_W = `OJV_PCS_W;
  localparam NPC = `OJV_PIECES;
  localparam BEAT = 4;
  localparam NSLOT = 8;
  localparam SLOT_W = 3;
  localparam PTR_W = SLOT_W + 1;
  localparam CNT_W = 4;
  localparam WIN_W = ELEM_W - 3;

  // Pass header fields
  localparam H_ENT = 0;
  localparam H_TAG = H_ENT + ENT_W;
  localparam H_STORE = H_TAG + TAG_W;
  localparam H_FOF = H_STORE + 1;
  localparam H_ORD = H_FOF + 1;
  localparam H_WIN = H_ORD + 1;
  localparam H_CHECK = H_WIN + 1;
  localparam H_REG = H_CHECK + 1;
  localparam H_W = H_REG + PREG_W;

  localparam [PTR_W-1:0] SLOTS_ALL = NSLOT;
  localparam [PTR_W-1:0] OPEN_WINDOW = 4'd4;
  localparam [PTR_W-1:0] OPEN_RUN = 4'd1;
  localparam [CNT_W-1:0] LINE_FULL = NPC;


  function hdr_killed;
    input kill_on;
    input [NUM_OPS-1:0] entries;
    input [`OJV_NUM_TAGS-1:0] tags;
    input [H_W-1:0] hdr;
    begin
      hdr_killed = kill_on & (hdr[H_STORE] ? entries[hdr[H_ENT+:ENT_W]] : tags[hdr[H_TAG+:TAG_W]]);
    end
  endfunction

  // Input beat and skid
  reg beat_valid_reg;
  reg beat_valid_next;
  reg [BEAT-1:0] beat_pend_reg;
  reg [BEAT-1:0] beat_pend_next;
  reg beat_last_reg;
  reg beat_last_next;
  reg [H_W-1:0] beat_hdr_reg;
  reg [H_W-1:0] beat_hdr_next;
  reg [BEAT*LINE_W-1:0] beat_line_reg;
  reg [BEAT*LINE_W-1:0] beat_line_next;
  reg [BEAT*PC_W-1:0] beat_pcs_reg;
  reg [BEAT*PC_W-1:0] beat_pcs_next;
  reg skid_valid_reg;
  reg skid_valid_next;
  reg [BEAT-1:0] skid_pend_reg;
  reg skid_last_reg;
  reg [H_W-1:0] skid_hdr_reg;
  reg [BEAT*LINE_W-1:0] skid_line_reg;
  reg [BEAT*PC_W-1:0] skid_pcs_reg;

  // Slot ring
  reg [PTR_W-1:0] head_reg;
  reg [PTR_W-1:0] head_next;
  reg [PTR_W-1:0] open_reg;
  reg [PTR_W-1:0] open_next;
  reg [PTR_W-1:0] tail_reg;
  reg [PTR_W-1:0] tail_next;
  reg [WIN_W-1:0] win_reg;
  reg [WIN_W-1:0] win_next;
  reg [NSLOT-1:0] slot_valid_reg;
  reg [NSLOT-1:0] slot_valid_next;
  reg [NSLOT-1:0] slot_last_reg;
  reg [NSLOT-1:0] slot_last_next;
  reg [NSLOT-1:0] slot_end_reg;
  reg [NSLOT-1:0] slot_end_next;
  reg [NSLOT*H_W-1:0] slot_hdr_reg;
  reg [NSLOT*H_W-1:0] slot_hdr_next;
  reg [NSLOT*LINE_W-1:0] slot_line_reg;
  reg [NSLOT*LINE_W-1:0] slot_line_next;
  reg [NSLOT*CNT_W-1:0] slot_cnt_reg;
  reg [NSLOT*CNT_W-1:0] slot_cnt_next;
  reg [NSLOT*VLENB-1:0] slot_bmask_reg;
  reg [NSLOT*VLENB-1:0] slot_bmask_next;
  reg [NSLOT*PCS_W-1:0] slot_pcs_reg;
  reg [NSLOT*PCS_W-1:0] slot_pcs_next;

  // Output register
  reg out_valid_reg;
  reg out_valid_next;
  reg out_last_reg;
  reg out_last_next;
  reg out_end_reg;
  reg out_end_next;
  reg [H_W-1:0] out_hdr_reg;
  reg [H_W-1:0] out_hdr_next;
  reg [LINE_W-1:0] out_line_reg;
  reg [LINE_W-1:0] out_line_next;
  reg [VLENB-1:0] out_bmask_reg;
  reg [VLENB-1:0] out_bmask_next;
  reg [PCS_W-1:0] out_pcs_reg;
  reg [PCS_W-1:0] out_pcs_next;

  // Input side
  wire [H_W-1:0] ps_hdr = {
    ps_reg, ps_check, ps_window, ps_ord, ps_fof, ps_kind == `OJV_ITEM_STORE, ps_tag, ps_ent
  };
  wire in_fire = ps_valid & ps_ready;
  wire in_killed = hdr_killed(kill_valid, kill_ent, kill_mask, ps_hdr);
  wire beat_killed = hdr_killed(kill_valid, kill_ent, kill_mask, beat_hdr_reg);
  wire skid_killed = hdr_killed(kill_valid, kill_ent, kill_mask, skid_hdr_reg);
  wire out_killed = hdr_killed(kill_valid, kill_ent, kill_mask, out_hdr_reg);
  wire work = beat_valid_reg & ~beat_killed;
  wire win_mode = beat_hdr_reg[H_WIN];

  // Ring occupancy
  wire [PTR_W-1:0] used_count = tail_reg - head_reg;
  wire [PTR_W-1:0] open_count = tail_reg - open_reg;
  wire [PTR_W-1:0] closed_count = open_reg - head_reg;
  wire [SLOT_W-1:0] newest = tail_reg[SLOT_W-1:0] - 1'b1;
  wire room = (used_count != SLOTS_ALL);
  wire [PTR_W-1:0] open_max = win_mode ? OPEN_WINDOW : OPEN_RUN;

  // Beat pieces and slot state, unpacked
  reg [PC_W-1:0] piece[0:BEAT-1];
  reg [LINE_W-1:0] line[0:BEAT-1];
  reg [WIN_W-1:0] piece_win[0:BEAT-1];
  reg [VLENB-1:0] piece_bmask[0:BEAT-1];
  reg [SLOT_W-1:0] slot_dist[0:NSLOT-1];
  reg [NSLOT-1:0] slot_open;
  reg [NSLOT-1:0] slot_killed;
  reg [BEAT*NSLOT-1:0] hit;
  reg [BEAT*BEAT-1:0] same_line;
  reg [6:0] piece_hi;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [ELEM_W-1:0] piece_elem;
  /* verilator lint_on UNUSEDSIGNAL */

  always @* begin : unpack
    integer k;
    integer s;
    integer j;
    for (k = 0; k < BEAT; k = k + 1) begin
      piece[k] = beat_pcs_reg[k*PC_W+:PC_W];
      line[k] = beat_line_reg[k*LINE_W+:LINE_W];
      piece_elem = piece[k][`OJV_PC_ELEM];
      piece_win[k] = piece_elem[ELEM_W-1:3];
      piece_hi = {1'b0, piece[k][`OJV_PC_OFF]} + {4'd0, piece[k][`OJV_PC_LEN]};
      for (j = 0; j < VLENB; j = j + 1) begin
        piece_bmask[k][j] = (j >= piece[k][`OJV_PC_OFF]) && (j <= piece_hi);
      end
    end
    for (s = 0; s < NSLOT; s = s + 1) begin
      slot_dist[s]   = s[SLOT_W-1:0] - open_reg[SLOT_W-1:0];
      slot_open[s]   = ({1'b0, slot_dist[s]} < open_count);
      slot_killed[s] = hdr_killed(kill_valid, kill_ent, kill_mask, slot_hdr_reg[s*H_W+:H_W]);
    end

    // Line matches: against open slots, and between pieces of the beat
    for (k = 0; k < BEAT; k = k + 1) begin
      for (s = 0; s < NSLOT; s = s + 1) begin
        hit[k*NSLOT+s] = slot_open[s] && (slot_line_reg[s*LINE_W+:LINE_W] == line[k]) &&
            (!win_mode || (piece_win[k] == win_reg));
      end
      for (j = 0; j < BEAT; j = j + 1) begin
        same_line[k*BEAT+j] = (line[k] == line[j]) && (!win_mode || (piece_win[k] == piece_win[j]));
      end
    end
  end

  // Placement of the beat's pieces. Each decision is taken from the hit matrix
  // and from the one piece that opens a line, so the four pieces are placed in
  // parallel rather than through a chain of each other's results.
  reg [BEAT-1:0] pend;
  reg [BEAT*NSLOT-1:0] join_old;
  reg [BEAT*NSLOT-1:0] full_old;
  reg [BEAT*NSLOT*2-1:0] earlier;
  reg [BEAT-1:0] need;
  reg [BEAT-1:0] take;
  reg [BEAT-1:0] to_new;
  reg [SLOT_W-1:0] to_slot[0:BEAT-1];
  reg [SLOT_W-1:0] to_pos[0:BEAT-1];
  reg [NSLOT*3-1:0] joins;
  reg [2:0] new_count;
  reg found;
  reg opened;
  reg blocked;
  reg [1:0] first_new;
  reg [NSLOT-1:0] full_first;
  reg [SLOT_W-1:0] full_slot;
  reg [NSLOT-1:0] closing;
  reg [PTR_W-1:0] open_closed;
  reg [NSLOT-1:0] join_row;
  reg [1:0] count;
  reg [CNT_W-1:0] fill_level;
  reg end_now;
  reg end_alloc;
  reg mark_newest;
  reg pass_killed;
  reg beat_done;
  reg beat_load;

  always @* begin : place
    integer k;
    integer s;
    integer j;

    // Open lines with room, counting the beat's earlier pieces on each
    for (k = 0; k < BEAT; k = k + 1) begin
      pend[k] = work && beat_pend_reg[k];
    end
    for (k = 0; k < BEAT; k = k + 1) begin
      for (s = 0; s < NSLOT; s = s + 1) begin
        count = 2'd0;
        for (j = 0; j < k; j = j + 1) begin
          if (pend[j] && hit[j*NSLOT+s]) begin
            count = count + 1'b1;
          end
        end
        earlier[(k*NSLOT+s)*2+:2] = count;
        fill_level = slot_cnt_reg[s*CNT_W+:CNT_W] + {2'd0, count};
        join_old[k*NSLOT+s] = hit[k*NSLOT+s] && (fill_level < LINE_FULL);
        full_old[k*NSLOT+s] = hit[k*NSLOT+s] && !(fill_level < LINE_FULL);
      end
      need[k] = pend[k] && (join_old[k*NSLOT+:NSLOT] == {NSLOT{1'b0}});
    end

    // The first piece without an open line opens one
    found = 1'b0;
    first_new = 2'd0;
    for (k = BEAT - 1; k >= 0; k = k - 1) begin
      if (need[k]) begin
        found = 1'b1;
        first_new = k[1:0];
      end
    end
    opened = found && room;

    // What closes before it opens
    full_first = {NSLOT{1'b0}};
    for (k = 0; k < BEAT; k = k + 1) begin
      if (first_new == k[1:0]) begin
        full_first = full_old[k*NSLOT+:NSLOT];
      end
    end
    full_slot = {SLOT_W{1'b0}};
    for (s = 0; s < NSLOT; s = s + 1) begin
      if (full_first[s]) begin
        full_slot = s[SLOT_W-1:0];
      end
    end
    closing = {NSLOT{1'b0}};
    open_closed = open_reg;
    if (opened) begin
      if (win_mode && (open_count != {PTR_W{1'b0}}) && (piece_win[first_new] != win_reg)) begin
        closing = slot_open;
        open_closed = tail_reg;
      end else if (full_first != {NSLOT{1'b0}}) begin
        for (s = 0; s < NSLOT; s = s + 1) begin
          closing[s] = slot_open[s] && (slot_dist[s] <= slot_dist[full_slot]);
        end
        open_closed = open_reg + {1'b0, slot_dist[full_slot]} + 1'b1;
      end else if (open_count == open_max) begin
        closing[open_reg[SLOT_W-1:0]] = 1'b1;
        open_closed = open_reg + 1'b1;
      end
    end

    // Pieces after the opening join a line that stays open, or the new one;
    // the first piece that can do neither waits for the next cycle
    take = {BEAT{1'b0}};
    to_new = {BEAT{1'b0}};
    joins = {(NSLOT * 3) {1'b0}};
    new_count = 3'd0;
    blocked = 1'b0;
    for (k = 0; k < BEAT; k = k + 1) begin
      to_slot[k] = {SLOT_W{1'b0}};
      to_pos[k]  = {SLOT_W{1'b0}};
      join_row   = join_old[k*NSLOT+:NSLOT];
      if (found && (k[1:0] > first_new)) begin
        join_row = join_row & ~closing;
      end
      if (pend[k] && !blocked) begin
        if (found && (k[1:0] == first_new)) begin
          take[k]   = opened;
          to_new[k] = opened;
        end else if (join_row != {NSLOT{1'b0}}) begin
          take[k] = 1'b1;
        end else if (opened && (k[1:0] > first_new) && same_line[k*BEAT+{30'd0, first_new}]) begin
          take[k]   = 1'b1;
          to_new[k] = 1'b1;
        end
        blocked = !take[k];
      end
      if (take[k] && to_new[k]) begin
        to_pos[k] = new_count;
        new_count = new_count + 1'b1;
      end else if (take[k]) begin
        for (s = 0; s < NSLOT; s = s + 1) begin
          if (join_row[s]) begin
            to_slot[k] = s[SLOT_W-1:0];
            fill_level = slot_cnt_reg[s*CNT_W+:CNT_W] + {2'd0, earlier[(k*NSLOT+s)*2+:2]};
            to_pos[k] = fill_level[SLOT_W-1:0];
            joins[s*3+:3] = joins[s*3+:3] + 1'b1;
          end
        end
      end
    end

    // Pass end: the newest line takes the last flag, or an end item is queued
    end_now = work && beat_last_reg && ((beat_pend_reg & ~take) == {BEAT{1'b0}}) &&
        (opened || (open_count != {PTR_W{1'b0}}) || room);
    end_alloc = end_now && !opened && (open_count == {PTR_W{1'b0}});
    mark_newest = end_now && !opened && (open_count != {PTR_W{1'b0}});

    // A kill of the pass that owns the open lines closes them; their slots drop
    pass_killed = (open_count != {PTR_W{1'b0}}) && slot_killed[newest];

    beat_done = work && ((beat_pend_reg & ~take) == {BEAT{1'b0}}) && (!beat_last_reg || end_now);
    beat_load = !beat_valid_reg || beat_killed || beat_done;
  end

  // Next state
  reg [VLENB-1:0] new_bmask;
  reg [PCS_W-1:0] new_pcs;
  reg [LINE_W-1:0] new_line;
  reg pop;
  reg out_free;

  always @* begin : update
    integer k;
    integer s;
    integer j;
    // Beat and skid
    beat_valid_next = beat_valid_reg && !beat_killed;
    beat_pend_next  = beat_pend_reg & ~take;
    beat_last_next  = beat_last_reg;
    beat_hdr_next   = beat_hdr_reg;
    beat_line_next  = beat_line_reg;
    beat_pcs_next   = beat_pcs_reg;
    skid_valid_next = skid_valid_reg && !skid_killed;
    if (beat_load) begin
      if (skid_valid_reg && !skid_killed) begin
        beat_valid_next = 1'b1;
        beat_pend_next  = skid_pend_reg;
        beat_last_next  = skid_last_reg;
        beat_hdr_next   = skid_hdr_reg;
        beat_line_next  = skid_line_reg;
        beat_pcs_next   = skid_pcs_reg;
        skid_valid_next = 1'b0;
      end else begin
        beat_valid_next = in_fire && !in_killed;
        beat_pend_next  = ps_pvalid;
        beat_last_next  = ps_last;
        beat_hdr_next   = ps_hdr;
        beat_line_next  = ps_line;
        beat_pcs_next   = ps_piece;
      end
    end else if (in_fire && !in_killed) begin
      skid_valid_next = 1'b1;
    end

    // New line contents
    new_bmask = {VLENB{1'b0}};
    new_pcs   = {PCS_W{1'b0}};
    new_line  = {LINE_W{1'b0}};
    for (k = 0; k < BEAT; k = k + 1) begin
      if (take[k] && to_new[k]) begin
        new_bmask = new_bmask | piece_bmask[k];
        if (to_pos[k] == {SLOT_W{1'b0}}) begin
          new_line = line[k];
        end
        for (j = 0; j < BEAT; j = j + 1) begin
          if (to_pos[k] == j[SLOT_W-1:0]) begin
            new_pcs[j*PC_W+:PC_W] = piece[k];
          end
        end
      end
    end

    // Ring pointers
    out_free  = !out_valid_reg || lq_ready || out_killed;
    pop       = (closed_count != {PTR_W{1'b0}}) && out_free;
    head_next = head_reg + {{(PTR_W - 1) {1'b0}}, pop};
    tail_next = tail_reg + {{(PTR_W - 1) {1'b0}}, opened || end_alloc};
    open_next = open_closed;
    if (end_now) begin
      open_next = tail_next;
    end
    if (pass_killed) begin
      open_next = tail_reg;
    end
    win_next = opened ? piece_win[first_new] : win_reg;

    // Slots: every write has a fixed place, selected by compares
    slot_valid_next = slot_valid_reg & ~slot_killed;
    slot_last_next = slot_last_reg;
    slot_end_next = slot_end_reg;
    slot_hdr_next = slot_hdr_reg;
    slot_line_next = slot_line_reg;
    slot_cnt_next = slot_cnt_reg;
    slot_bmask_next = slot_bmask_reg;
    slot_pcs_next = slot_pcs_reg;
    for (s = 0; s < NSLOT; s = s + 1) begin
      slot_cnt_next[s*CNT_W+:CNT_W] = slot_cnt_reg[s*CNT_W+:CNT_W] + {1'b0, joins[s*3+:3]};
      for (k = 0; k < BEAT; k = k + 1) begin
        if (take[k] && !to_new[k] && (to_slot[k] == s[SLOT_W-1:0])) begin
          slot_bmask_next[s*VLENB+:VLENB] = slot_bmask_next[s*VLENB+:VLENB] | piece_bmask[k];
          for (j = 0; j < NPC; j = j + 1) begin
            if (to_pos[k] == j[SLOT_W-1:0]) begin
              slot_pcs_next[(s*NPC+j)*PC_W+:PC_W] = piece[k];
            end
          end
        end
      end
      if (mark_newest && (newest == s[SLOT_W-1:0])) begin
        slot_last_next[s] = 1'b1;
      end
      if ((opened || end_alloc) && (tail_reg[SLOT_W-1:0] == s[SLOT_W-1:0])) begin
        slot_valid_next[s] = 1'b1;
        slot_last_next[s] = end_now;
        slot_end_next[s] = end_alloc;
        slot_hdr_next[s*H_W+:H_W] = beat_hdr_reg;
        slot_line_next[s*LINE_W+:LINE_W] = new_line;
        slot_cnt_next[s*CNT_W+:CNT_W] = {1'b0, new_count};
        slot_bmask_next[s*VLENB+:VLENB] = new_bmask;
        slot_pcs_next[s*PCS_W+:PCS_W] = new_pcs;
      end
    end

    // Output register
    out_valid_next = out_valid_reg && !lq_ready && !out_killed;
    out_last_next  = out_last_reg;
    out_end_next   = out_end_reg;
    out_hdr_next   = out_hdr_reg;
    out_line_next  = out_line_reg;
    out_bmask_next = out_bmask_reg;
    out_pcs_next   = out_pcs_reg;
    if (pop) begin
      out_valid_next = 1'b0;
      out_last_next  = 1'b0;
      out_end_next   = 1'b0;
      out_hdr_next   = {H_W{1'b0}};
      out_line_next  = {LINE_W{1'b0}};
      out_bmask_next = {VLENB{1'b0}};
      out_pcs_next   = {PCS_W{1'b0}};
      for (s = 0; s < NSLOT; s = s + 1) begin
        if (head_reg[SLOT_W-1:0] == s[SLOT_W-1:0]) begin
          out_valid_next = slot_valid_reg[s] && !slot_killed[s];
          out_last_next  = slot_last_reg[s];
          out_end_next   = slot_end_reg[s];
          out_hdr_next   = slot_hdr_reg[s*H_W+:H_W];
          out_line_next  = slot_line_reg[s*LINE_W+:LINE_W];
          out_bmask_next = slot_bmask_reg[s*VLENB+:VLENB];
          out_pcs_next   = slot_pcs_reg[s*PCS_W+:PCS_W];
        end
      end
    end
  end

  // Control registers
  always @(posedge clk) begin
    if (!rst_n) begin
      beat_valid_reg <= 1'b0;
      skid_valid_reg <= 1'b0;
      head_reg       <= {PTR_W{1'b0}};
      open_reg       <= {PTR_W{1'b0}};
      tail_reg       <= {PTR_W{1'b0}};
      win_reg        <= {WIN_W{1'b0}};
      slot_valid_reg <= {NSLOT{1'b0}};
      slot_last_reg  <= {NSLOT{1'b0}};
      slot_end_reg   <= {NSLOT{1'b0}};
      slot_cnt_reg   <= {(NSLOT * CNT_W) {1'b0}};
      out_valid_reg  <= 1'b0;
      out_last_reg   <= 1'b0;
      out_end_reg    <= 1'b0;
    end else begin
      beat_valid_reg <= beat_valid_next;
      skid_valid_reg <= skid_valid_next;
      head_reg       <= head_next;
      open_reg       <= open_next;
      tail_reg       <= tail_next;
      win_reg        <= win_next;
      slot_valid_reg <= slot_valid_next;
      slot_last_reg  <= slot_last_next;
      slot_end_reg   <= slot_end_next;
      slot_cnt_reg   <= slot_cnt_next;
      out_valid_reg  <= out_valid_next;
      out_last_reg   <= out_last_next;
      out_end_reg    <= out_end_next;
    end
  end

  // Datapath registers, not reset
  always @(posedge clk) begin
    beat_pend_reg  <= beat_pend_next;
    beat_last_reg  <= beat_last_next;
    beat_hdr_reg   <= beat_hdr_next;
    beat_line_reg  <= beat_line_next;
    beat_pcs_reg   <= beat_pcs_next;
    slot_hdr_reg   <= slot_hdr_next;
    slot_line_reg  <= slot_line_next;
    slot_bmask_reg <= slot_bmask_next;
    slot_pcs_reg   <= slot_pcs_next;
    out_hdr_reg    <= out_hdr_next;
    out_line_reg   <= out_line_next;
    out_bmask_reg  <= out_bmask_next;
    out_pcs_reg    <= out_pcs_next;

    // The skid takes every accepted beat and is read only while its valid is
    // set. Loading it only when the beat register is busy put the whole
    // placement decision on the enable of 400 flops.
    if (in_fire) begin
      skid_pend_reg <= ps_pvalid;
      skid_last_reg <= ps_last;
      skid_hdr_reg  <= ps_hdr;
      skid_line_reg <= ps_line;
      skid_pcs_reg  <= ps_piece;
    end
  end

  // Outputs
  assign ps_ready = rst_n && !skid_valid_reg;
  assign lq_valid = rst_n && out_valid_reg;
  assign lq_kind   = out_hdr_reg[H_STORE] ?
      (out_end_reg ? `OJV_ITEM_STORE_END : `OJV_ITEM_STORE) :
      (out_end_reg ? `OJV_ITEM_LOAD_END : `OJV_ITEM_LOAD);
  assign lq_last = out_last_reg;
  assign lq_ent = out_hdr_reg[H_ENT+:ENT_W];
  assign lq_tag = out_hdr_reg[H_TAG+:TAG_W];
  assign lq_fof = out_hdr_reg[H_FOF];
  assign lq_va = {out_line_reg, {LOGB{1'b0}}};
  assign lq_bmask = out_end_reg ? {VLENB{1'b0}} : out_bmask_reg;
  assign lq_elem = out_end_reg ? {ELEM_W{1'b0}} : out_pcs_reg[`OJV_PC_ELEM];
  assign lq_reg = out_hdr_reg[H_REG+:PREG_W];
  assign lq_list = 1'b1;
  assign lq_ord = out_hdr_reg[H_ORD];
  assign lq_check = out_hdr_reg[H_CHECK];
  assign lq_pieces = out_pcs_reg;
  assign busy = beat_valid_reg || skid_valid_reg || (used_count != {PTR_W{1'b0}}) || out_valid_reg;

endmodule
