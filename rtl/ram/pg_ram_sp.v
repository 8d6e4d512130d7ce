module pg_ram_sp #(
    parameter DEPTH = 4096,
    parameter WIDTH = 39
) (
    input                      clk,
    input                      enable,
    input                      write,
    input  [$clog2(DEPTH)-1:0] address,
    input  [        WIDTH-1:0] write_data,
    output [        WIDTH-1:0] read_data
);

`ifdef PG_ASAP7_MACROS
  localparam ADDRESS_WIDTH = $clog2(DEPTH);
  localparam USE_DATA_MACRO = (DEPTH == 4096) && (WIDTH == 39);
  localparam USE_WIDE_MACRO = (DEPTH == 1024) && (WIDTH <= 256);

  generate
    if (USE_DATA_MACRO) begin : g_data_macro
      localparam MACRO_COUNT = 2;
      localparam MACRO_ADDRESS_WIDTH = 11;

      wire [WIDTH-1:0] macro_read_data[0:MACRO_COUNT-1];
      reg              select_reg;

      // the macro output is only valid for the half read last
      always @(posedge clk) begin
        if (enable) begin
          select_reg <= address[ADDRESS_WIDTH-1];
        end
      end

      genvar m;
      for (m = 0; m < MACRO_COUNT; m = m + 1) begin : g_macro
        fakeram7_2048x39 u_macro (
            .clk    (clk),
            .ce_in  (enable && (address[ADDRESS_WIDTH-1] == m)),
            .we_in  (write),
            .addr_in(address[MACRO_ADDRESS_WIDTH-1:0]),
            .wd_in  (write_data),
            .rd_out (macro_read_data[m])
        );
      end

      assign read_data = macro_read_data[select_reg];
    end else if (USE_WIDE_MACRO) begin : g_wide_macro
      localparam MACRO_COUNT = 4;
      localparam MACRO_ADDRESS_WIDTH = 8;
      localparam MACRO_WIDTH = 256;

      wire [MACRO_WIDTH-1:0] padded_write_data;
      wire [MACRO_WIDTH-1:0] macro_read_data   [0:MACRO_COUNT-1];
      reg  [            1:0] select_reg;

      assign padded_write_data = {{(MACRO_WIDTH - WIDTH) {1'b0}}, write_data};

      always @(posedge clk) begin
        if (enable) begin
          select_reg <= address[ADDRESS_WIDTH-1:MACRO_ADDRESS_WIDTH];
        end
      end

      genvar m;
      for (m = 0; m < MACRO_COUNT; m = m + 1) begin : g_macro
        fakeram7_256x256 u_macro (
            .clk    (clk),
            .ce_in  (enable && (address[ADDRESS_WIDTH-1:MACRO_ADDRESS_WIDTH] == m)),
            .we_in  (write),
            .addr_in(address[MACRO_ADDRESS_WIDTH-1:0]),
            .wd_in  (padded_write_data),
            .rd_out (macro_read_data[m])
        );
      end

      assign read_data = macro_read_data[select_reg][WIDTH-1:0];
    end else begin : g_array
      // shapes without a macro are built from flops
      reg [WIDTH-1:0] memory[0:DEPTH-1];
      reg [WIDTH-1:0] read_data_reg;

      always @(posedge clk) begin
        if (enable) begin
          read_data_reg <= memory[address];
          if (write) begin
            memory[address] <= write_data;
          end
        end
      end

      assign read_data = read_data_reg;
    end
  endgenerate
`else
  reg [WIDTH-1:0] memory[0:DEPTH-1];
  reg [WIDTH-1:0] read_data_reg;

  // read-first: a write cycle returns the previous word
  always @(posedge clk) begin
    if (enable) begin
      read_data_reg <= memory[address];
      if (write) begin
        memory[address] <= write_data;
      end
    end
  end

  assign read_data = read_data_reg;
`endif

endmodule
