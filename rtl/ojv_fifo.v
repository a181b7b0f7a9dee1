// Synchronous FIFO in flops with valid/ready on both sides
module ojv_fifo #(
    parameter WIDTH = 8,
    parameter DEPTH = 4
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       s_valid,
    output wire                       s_ready,
    input  wire [          WIDTH-1:0] s_data,
    output wire                       m_valid,
    input  wire                       m_ready,
    output wire [          WIDTH-1:0] m_data,
    output wire [$clog2(DEPTH+1)-1:0] count
);

  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam CNT_W = $clog2(DEPTH + 1);

  reg  [WIDTH-1:0] mem_reg    [0:DEPTH-1];
  reg  [PTR_W-1:0] head_reg;
  reg  [PTR_W-1:0] head_next;
  reg  [PTR_W-1:0] tail_reg;
  reg  [PTR_W-1:0] tail_next;
  reg  [CNT_W-1:0] count_reg;
  reg  [CNT_W-1:0] count_next;

  wire             push;
  wire             pop;

  assign s_ready = rst_n && (count_reg != DEPTH[CNT_W-1:0]);
  assign m_valid = (count_reg != {CNT_W{1'b0}});
  assign m_data  = mem_reg[head_reg];
  assign count   = count_reg;
  assign push    = s_valid && s_ready;
  assign pop     = m_valid && m_ready;

  // Pointer update
  always @* begin
    head_next  = head_reg;
    tail_next  = tail_reg;
    count_next = count_reg;
    if (push) begin
      tail_next = (tail_reg == DEPTH[PTR_W-1:0] - 1'b1) ? {PTR_W{1'b0}} : tail_reg + 1'b1;
    end
    if (pop) begin
      head_next = (head_reg == DEPTH[PTR_W-1:0] - 1'b1) ? {PTR_W{1'b0}} : head_reg + 1'b1;
    end
    if (push && !pop) begin
      count_next = count_reg + 1'b1;
    end else if (pop && !push) begin
      count_next = count_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg  <= {PTR_W{1'b0}};
      tail_reg  <= {PTR_W{1'b0}};
      count_reg <= {CNT_W{1'b0}};
    end else begin
      head_reg  <= head_next;
      tail_reg  <= tail_next;
      count_reg <= count_next;
    end
  end

  // Storage, not reset
  always @(posedge clk) begin
    if (push) begin
      mem_reg[tail_reg] <= s_data;
    end
  end

endmodule
