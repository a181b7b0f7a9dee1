// TLB model over the reference page table
// Model arithmetic mixes int with narrow port fields on purpose
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
module ojv_tb_tlb (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        m_tlb_valid,
    input  logic [51:0] m_tlb_vpn,
    input  logic        m_tlb_store,
    output logic        s_tlb_valid,
    output logic [ 1:0] s_tlb_status,
    output logic [35:0] s_tlb_ppn
);
  import ojv_ref_pkg::*;

  localparam int CREDITS = 4;

  // Settings
  int min_latency = 1;
  int max_latency = 1;
  int miss_percent = 0;  // random miss-retry replies
  bit first_miss_per_page = 0;  // every page misses once, then always hits
  int page_latency[longint unsigned];  // latency of every request for these pages

  typedef struct {
    longint unsigned vpn;
    bit store;
    longint unsigned due;
  } req_t;

  req_t requests[$];
  bit seen_page[longint unsigned];
  longint unsigned cycle = 0;
  longint unsigned last_due = 0;
  int requests_total = 0;
  int misses_total = 0;

  function automatic void clear_pages();
    seen_page.delete();
  endfunction

  function automatic int pick_latency();
    if (max_latency <= min_latency) return min_latency;
    return min_latency + int'($urandom_range(max_latency - min_latency));
  endfunction

  always @(posedge clk) begin : step
    cycle++;
    if (!rst_n) begin
      requests.delete();
      s_tlb_valid <= 0;
      s_tlb_status <= 0;
      s_tlb_ppn <= 0;
      last_due = 0;
    end else begin
      automatic req_t req;
      automatic bit reply = 0;
      automatic longint unsigned pa;
      automatic int status;

      // New request; a reply is visible no earlier than the next cycle
      if (m_tlb_valid) begin
        requests_total++;
        req.vpn   = m_tlb_vpn;
        req.store = m_tlb_store;
        if (page_latency.exists(m_tlb_vpn)) req.due = cycle + longint'(page_latency[m_tlb_vpn]) - 1;
        else req.due = cycle + longint'(pick_latency()) - 1;
        if (req.due <= last_due) req.due = last_due + 1;
        last_due = req.due;
        requests.push_back(req);
        if (requests.size() > CREDITS)
          fail($sformatf(
               "TLB: %0d requests outstanding, at most %0d allowed", requests.size(), CREDITS));
      end

      // Reply of the oldest request when due
      if (requests.size() != 0 && requests[0].due <= cycle) begin
        req = requests.pop_front();
        reply = 1;
        status = translate(req.vpn << 12, req.store, pa);
        if (first_miss_per_page && !seen_page.exists(req.vpn)) begin
          seen_page[req.vpn] = 1;
          status = TLB_MISS;
        end else if (miss_percent != 0 && $urandom_range(99) < miss_percent) status = TLB_MISS;
        if (status == TLB_MISS) misses_total++;
        s_tlb_valid <= 1;
        s_tlb_status <= 2'(status);
        s_tlb_ppn <= (status == TLB_OK) ? pa[47:12] : 36'($urandom());
      end
      if (!reply) begin
        s_tlb_valid <= 0;
        s_tlb_status <= 2'($urandom());
        s_tlb_ppn <= 36'($urandom());
      end
    end
  end

endmodule
