// Ports, instance, control outputs and idle inputs of ojv_lsu for the gate-level testbenches

  reg clk = 1'b0;
  reg rst_n;

  // Inputs
  reg s_disp_valid;
  reg [`OJV_TAG_W-1:0] s_disp_tag;
  reg s_disp_store;
  reg [1:0] s_disp_mop;
  reg [4:0] s_disp_umop;
  reg [2:0] s_disp_nf;
  reg [2:0] s_disp_width;
  reg s_disp_vm;
  reg [7:0] s_disp_vtype;
  reg s_disp_vill;
  reg [`OJV_ELEM_W-1:0] s_disp_vl;
  reg [`OJV_ELEM_W-1:0] s_disp_vstart;
  reg [`OJV_VA_W-1:0] s_disp_base;
  reg [`OJV_VA_W-1:0] s_disp_stride;
  reg [`OJV_PREG_W-1:0] s_disp_vd;
  reg [`OJV_PREG_W-1:0] s_disp_vs2;
  reg [`OJV_PREG_W-1:0] s_disp_vmask;
  reg [`OJV_PREG_W-1:0] s_disp_vdold;
  reg s_commit_valid;
  reg [`OJV_TAG_W-1:0] s_commit_tag;
  reg s_kill_valid;
  reg [`OJV_TAG_W-1:0] s_kill_tag;
  reg s_fence_valid;
  reg [VLEN-1:0] s_vrfa_data;
  reg [VLEN-1:0] s_vrfb_data;
  reg s_tlb_valid;
  reg [1:0] s_tlb_status;
  reg [`OJV_PPN_W-1:0] s_tlb_ppn;
  reg m_axi_arready;
  reg m_axi_rvalid;
  reg [AXI_ID_W-1:0] m_axi_rid;
  reg [VLEN-1:0] m_axi_rdata;
  reg [1:0] m_axi_rresp;
  reg m_axi_rlast;
  reg m_axi_awready;
  reg m_axi_wready;
  reg m_axi_bvalid;
  reg [AXI_ID_W-1:0] m_axi_bid;
  reg [1:0] m_axi_bresp;
  reg s_apb_psel;
  reg s_apb_penable;
  reg s_apb_pwrite;
  reg [11:0] s_apb_paddr;
  reg [31:0] s_apb_pwdata;

  // Outputs
  wire s_disp_ready;
  wire s_fence_ready;
  wire m_cpl_valid;
  wire [`OJV_TAG_W-1:0] m_cpl_tag;
  wire m_cpl_trap;
  wire [`OJV_CAUSE_W-1:0] m_cpl_cause;
  wire [`OJV_ELEM_W-1:0] m_cpl_vstart;
  wire m_cpl_vl_valid;
  wire [`OJV_ELEM_W-1:0] m_cpl_vl;
  wire m_vrfa_valid;
  wire [`OJV_PREG_W-1:0] m_vrfa_reg;
  wire m_vrfb_valid;
  wire [`OJV_PREG_W-1:0] m_vrfb_reg;
  wire m_vrfw_valid;
  wire [`OJV_PREG_W-1:0] m_vrfw_reg;
  wire [VLEN-1:0] m_vrfw_data;
  wire [VLEN/8-1:0] m_vrfw_be;
  wire m_tlb_valid;
  wire [`OJV_VPN_W-1:0] m_tlb_vpn;
  wire m_tlb_store;
  wire m_axi_arvalid;
  wire [AXI_ID_W-1:0] m_axi_arid;
  wire [PA_W-1:0] m_axi_araddr;
  wire [7:0] m_axi_arlen;
  wire [2:0] m_axi_arsize;
  wire [1:0] m_axi_arburst;
  wire m_axi_rready;
  wire m_axi_awvalid;
  wire [AXI_ID_W-1:0] m_axi_awid;
  wire [PA_W-1:0] m_axi_awaddr;
  wire [7:0] m_axi_awlen;
  wire [2:0] m_axi_awsize;
  wire [1:0] m_axi_awburst;
  wire m_axi_wvalid;
  wire [VLEN-1:0] m_axi_wdata;
  wire [VLEN/8-1:0] m_axi_wstrb;
  wire m_axi_wlast;
  wire m_axi_bready;
  wire [31:0] s_apb_prdata;
  wire s_apb_pready;
  wire s_apb_pslverr;
  wire irq;

  ojv_lsu dut (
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
      .s_disp_base   (s_disp_base),
      .s_disp_stride (s_disp_stride),
      .s_disp_vd     (s_disp_vd),
      .s_disp_vs2    (s_disp_vs2),
      .s_disp_vmask  (s_disp_vmask),
      .s_disp_vdold  (s_disp_vdold),
      .s_commit_valid(s_commit_valid),
      .s_commit_tag  (s_commit_tag),
      .s_kill_valid  (s_kill_valid),
      .s_kill_tag    (s_kill_tag),
      .s_fence_valid (s_fence_valid),
      .s_fence_ready (s_fence_ready),
      .m_cpl_valid   (m_cpl_valid),
      .m_cpl_tag     (m_cpl_tag),
      .m_cpl_trap    (m_cpl_trap),
      .m_cpl_cause   (m_cpl_cause),
      .m_cpl_vstart  (m_cpl_vstart),
      .m_cpl_vl_valid(m_cpl_vl_valid),
      .m_cpl_vl      (m_cpl_vl),
      .m_vrfa_valid  (m_vrfa_valid),
      .m_vrfa_reg    (m_vrfa_reg),
      .s_vrfa_data   (s_vrfa_data),
      .m_vrfb_valid  (m_vrfb_valid),
      .m_vrfb_reg    (m_vrfb_reg),
      .s_vrfb_data   (s_vrfb_data),
      .m_vrfw_valid  (m_vrfw_valid),
      .m_vrfw_reg    (m_vrfw_reg),
      .m_vrfw_data   (m_vrfw_data),
      .m_vrfw_be     (m_vrfw_be),
      .m_tlb_valid   (m_tlb_valid),
      .m_tlb_vpn     (m_tlb_vpn),
      .m_tlb_store   (m_tlb_store),
      .s_tlb_valid   (s_tlb_valid),
      .s_tlb_status  (s_tlb_status),
      .s_tlb_ppn     (s_tlb_ppn),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .s_apb_psel    (s_apb_psel),
      .s_apb_penable (s_apb_penable),
      .s_apb_pwrite  (s_apb_pwrite),
      .s_apb_paddr   (s_apb_paddr),
      .s_apb_pwdata  (s_apb_pwdata),
      .s_apb_prdata  (s_apb_prdata),
      .s_apb_pready  (s_apb_pready),
      .s_apb_pslverr (s_apb_pslverr),
      .irq           (irq)
  );

  always #1 clk = ~clk;

  // Control outputs
  wire [NUM_CONTROLS-1:0] controls = {
    s_disp_ready,
    s_fence_ready,
    m_cpl_valid,
    m_cpl_vl_valid,
    m_vrfa_valid,
    m_vrfb_valid,
    m_vrfw_valid,
    m_tlb_valid,
    m_axi_arvalid,
    m_axi_rready,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    s_apb_pready,
    s_apb_pslverr,
    irq
  };

  // Every input held low (s_disp_vm high) with rst_n asserted
  task automatic idle_inputs();
      rst_n = 1'b0;
      s_disp_valid = 1'b0;
      s_disp_tag = '0;
      s_disp_store = 1'b0;
      s_disp_mop = '0;
      s_disp_umop = '0;
      s_disp_nf = '0;
      s_disp_width = '0;
      s_disp_vm = 1'b1;
      s_disp_vtype = '0;
      s_disp_vill = 1'b0;
      s_disp_vl = '0;
      s_disp_vstart = '0;
      s_disp_base = '0;
      s_disp_stride = '0;
      s_disp_vd = '0;
      s_disp_vs2 = '0;
      s_disp_vmask = '0;
      s_disp_vdold = '0;
      s_commit_valid = 1'b0;
      s_commit_tag = '0;
      s_kill_valid = 1'b0;
      s_kill_tag = '0;
      s_fence_valid = 1'b0;
      s_vrfa_data = '0;
      s_vrfb_data = '0;
      s_tlb_valid = 1'b0;
      s_tlb_status = '0;
      s_tlb_ppn = '0;
      m_axi_arready = 1'b0;
      m_axi_rvalid = 1'b0;
      m_axi_rid = '0;
      m_axi_rdata = '0;
      m_axi_rresp = '0;
      m_axi_rlast = 1'b0;
      m_axi_awready = 1'b0;
      m_axi_wready = 1'b0;
      m_axi_bvalid = 1'b0;
      m_axi_bid = '0;
      m_axi_bresp = '0;
      s_apb_psel = 1'b0;
      s_apb_penable = 1'b0;
      s_apb_pwrite = 1'b0;
      s_apb_paddr = '0;
      s_apb_pwdata = '0;
  endtask
