// Page cache of the translation unit: recent 4 KiB pages in flops
//
// We compare one virtual page per cycle against every entry and return the
// physical page of the matching one. An entry filled by a store reply serves
// loads and stores, an entry filled by a load reply serves loads only. Fills
// go round robin, and a fence clears every entry in its cycle.
`include "ojv_defs.vh"

module ojv_xlat_pcache #(
    parameter ENTRIES = 8
) (
    input wire clk,
    input wire rst_n,
    input wire flush,

    // Lookup
    input  wire [`OJV_VPN_W-1:0] lookup_vpn,
    input  wire                  lookup_store,
    output wire                  lookup_hit,
    output reg  [`OJV_PPN_W-1:0] lookup_ppn,

    // Fill from a translated TLB reply
    input wire                  fill_valid,
    input wire [`OJV_VPN_W-1:0] fill_vpn,
    input wire [`OJV_PPN_W-1:0] fill_ppn,
    input wire                  fill_store
);

  localparam IDX_W = (ENTRIES > 1) ? $clog2(ENTRIES) : 1;

  reg     [   ENTRIES-1:0] valid_reg;
  reg     [   ENTRIES-1:0] valid_next;
  reg     [   ENTRIES-1:0] store_reg;
  reg     [   ENTRIES-1:0] store_next;
  reg     [`OJV_VPN_W-1:0] vpn_reg     [0:ENTRIES-1];
  reg     [`OJV_VPN_W-1:0] vpn_next    [0:ENTRIES-1];
  reg     [`OJV_PPN_W-1:0] ppn_reg     [0:ENTRIES-1];
  reg     [`OJV_PPN_W-1:0] ppn_next    [0:ENTRIES-1];
  reg     [     IDX_W-1:0] victim_reg;
  reg     [     IDX_W-1:0] victim_next;

  reg     [   ENTRIES-1:0] hit_vec;
  integer                  i;

  // Match and page select
  // Duplicate pages (one load entry and one store entry) carry the same
  // physical page, so the OR of the hit entries is the answer.
  always @* begin
    lookup_ppn = {`OJV_PPN_W{1'b0}};
    for (i = 0; i < ENTRIES; i = i + 1) begin
      hit_vec[i] = valid_reg[i] && (vpn_reg[i] == lookup_vpn) && (store_reg[i] || !lookup_store);
      if (hit_vec[i]) begin
        lookup_ppn = lookup_ppn | ppn_reg[i];
      end
    end
  end

  assign lookup_hit = |hit_vec;

  // Fill and flush
  always @* begin
    valid_next  = valid_reg;
    store_next  = store_reg;
    victim_next = victim_reg;
    for (i = 0; i < ENTRIES; i = i + 1) begin
      vpn_next[i] = vpn_reg[i];
      ppn_next[i] = ppn_reg[i];
    end

    if (fill_valid) begin
      valid_next[victim_reg] = 1'b1;
      store_next[victim_reg] = fill_store;
      vpn_next[victim_reg] = fill_vpn;
      ppn_next[victim_reg] = fill_ppn;
      victim_next = (victim_reg == ENTRIES[IDX_W-1:0] - 1'b1) ? {IDX_W{1'b0}} : victim_reg + 1'b1;
    end

    if (flush) begin
      valid_next = {ENTRIES{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg  <= {ENTRIES{1'b0}};
      victim_reg <= {IDX_W{1'b0}};
    end else begin
      valid_reg  <= valid_next;
      victim_reg <= victim_next;
    end
    store_reg <= store_next;
    for (i = 0; i < ENTRIES; i = i + 1) begin
      vpn_reg[i] <= vpn_next[i];
      ppn_reg[i] <= ppn_next[i];
    end
  end

endmodule
