module pg_bus_slice #(
    parameter WIDTH = 32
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

  reg              main_valid_reg;
  reg  [WIDTH-1:0] main_data_reg;
  reg              skid_valid_reg;
  reg  [WIDTH-1:0] skid_data_reg;
  reg              ready_reg;

  wire             accept = s_valid & ready_reg;
  wire             main_free = ~main_valid_reg | m_ready;

  // control
  always @(posedge clk) begin
    if (!rst_n) begin
      main_valid_reg <= 1'b0;
      skid_valid_reg <= 1'b0;
      ready_reg      <= 1'b0;
    end else begin
      if (main_free) begin
        main_valid_reg <= skid_valid_reg | accept;
        skid_valid_reg <= 1'b0;
        ready_reg      <= 1'b1;
      end else if (accept) begin
        skid_valid_reg <= 1'b1;
        ready_reg      <= 1'b0;
      end
    end
  end

  // payload
  always @(posedge clk) begin
    if (main_free) begin
      if (skid_valid_reg) begin
        main_data_reg <= skid_data_reg;
      end else if (accept) begin
        main_data_reg <= s_data;
      end
    end
    if (accept && !main_free) begin
      skid_data_reg <= s_data;
    end
  end

  assign s_ready = ready_reg;
  assign m_valid = main_valid_reg;
  assign m_data  = main_data_reg;

endmodule
