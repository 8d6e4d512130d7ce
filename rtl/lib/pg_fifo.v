module pg_fifo #(
    parameter WIDTH = 8,
    parameter DEPTH = 4
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             s_valid,
    output wire             s_ready,
    input  wire [WIDTH-1:0] s_data,
    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data
);

  // DEPTH must be a power of two, so the pointers wrap by themselves
  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam [COUNT_W-1:0] FULL_COUNT = DEPTH[COUNT_W-1:0];

  reg [WIDTH-1:0] entry_reg[0:DEPTH-1];
  reg [PTR_W-1:0] write_ptr_reg;
  reg [PTR_W-1:0] read_ptr_reg;
  reg [COUNT_W-1:0] count_reg;
  reg full_reg;
  reg empty_reg;

  wire push = s_valid & ~full_reg;
  wire pop = m_ready & ~empty_reg;

  reg [COUNT_W-1:0] count_next;

  always @(*) begin
    count_next = count_reg;
    if (push && !pop) begin
      count_next = count_reg + 1'b1;
    end else if (pop && !push) begin
      count_next = count_reg - 1'b1;
    end
  end

  // pointers and flags
  always @(posedge clk) begin
    if (!rst_n) begin
      write_ptr_reg <= {PTR_W{1'b0}};
      read_ptr_reg  <= {PTR_W{1'b0}};
      count_reg     <= {COUNT_W{1'b0}};
      // full in reset, so s_ready is low until the first cycle after it
      full_reg      <= 1'b1;
      empty_reg     <= 1'b1;
    end else begin
      if (push) begin
        write_ptr_reg <= write_ptr_reg + 1'b1;
      end
      if (pop) begin
        read_ptr_reg <= read_ptr_reg + 1'b1;
      end
      count_reg <= count_next;
      full_reg  <= (count_next == FULL_COUNT);
      empty_reg <= (count_next == {COUNT_W{1'b0}});
    end
  end

  // storage
  always @(posedge clk) begin
    if (push) begin
      entry_reg[write_ptr_reg] <= s_data;
    end
  end

  assign s_ready = ~full_reg;
  assign m_valid = ~empty_reg;
  assign m_data  = entry_reg[read_ptr_reg];

endmodule
