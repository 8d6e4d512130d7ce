`include "pg_defs.vh"

module pg_dtcm (
    input  wire                                      clk,
    input  wire                                      rst_n,
    input  wire [                `PG_DTCM_BANKS-1:0] bank_enable,
    input  wire [                `PG_DTCM_BANKS-1:0] bank_write,
    input  wire [             `PG_DTCM_BANKS*12-1:0] bank_index,
    input  wire [`PG_DTCM_BANKS*`PG_DTCM_WORD_W-1:0] bank_write_data,
    output wire [             `PG_DTCM_BANKS*32-1:0] bank_data,
    output wire [                `PG_DTCM_BANKS-1:0] bank_uncorrectable,
    output wire                                      dtcm_ready,
    output wire [                              31:0] ecc_count,
    output wire [               `PG_DTCM_ADDR_W-1:0] ecc_addr,
    output wire                                      ecc_uncorrectable
);

  localparam BANKS = `PG_DTCM_BANKS;
  localparam INDEX_WIDTH = 12;
  localparam WORD_WIDTH = `PG_DTCM_WORD_W;
  localparam DATA_WIDTH = 32;
  localparam BANK_SELECT_WIDTH = 2;

  reg                          ready_reg;
  reg  [      INDEX_WIDTH-1:0] init_index_reg;
  reg  [            BANKS-1:0] arrival_reg;
  reg  [BANKS*INDEX_WIDTH-1:0] arrival_index_reg;
  reg  [                 31:0] ecc_count_reg;
  reg  [  `PG_DTCM_ADDR_W-1:0] ecc_addr_reg;
  reg                          ecc_uncorrectable_reg;

  wire [            BANKS-1:0] ram_enable;
  wire [            BANKS-1:0] ram_write;
  wire [            BANKS-1:0] bank_corrected;
  wire [            BANKS-1:0] arrival_corrected;
  wire [            BANKS-1:0] arrival_uncorrectable;
  reg  [                  2:0] corrected_count;
  reg  [  `PG_DTCM_ADDR_W-1:0] error_offset;

  // initialisation sweep
  always @(posedge clk) begin
    if (!rst_n) begin
      ready_reg      <= 1'b0;
      init_index_reg <= {INDEX_WIDTH{1'b0}};
    end else if (!ready_reg) begin
      init_index_reg <= init_index_reg + 1'b1;
      if (init_index_reg == {INDEX_WIDTH{1'b1}}) begin
        ready_reg <= 1'b1;
      end
    end
  end

  assign dtcm_ready = ready_reg;

  // banks
  genvar b;
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      wire [INDEX_WIDTH-1:0] address;
      wire [ WORD_WIDTH-1:0] write_data;
      wire [ WORD_WIDTH-1:0] read_data;

      assign ram_enable[b] = !ready_reg || bank_enable[b];
      assign ram_write[b] = !ready_reg || bank_write[b];
      assign address = ready_reg ? bank_index[b*INDEX_WIDTH+:INDEX_WIDTH] : init_index_reg;
      assign write_data = ready_reg ? bank_write_data[b*WORD_WIDTH+:WORD_WIDTH] :
          {WORD_WIDTH{1'b0}};

      pg_ram_sp #(
          .DEPTH(`PG_DTCM_BANK_DEPTH),
          .WIDTH(WORD_WIDTH)
      ) u_ram (
          .clk       (clk),
          .enable    (ram_enable[b]),
          .write     (ram_write[b]),
          .address   (address),
          .write_data(write_data),
          .read_data (read_data)
      );

      pg_secded_dec u_decode (
          .codeword     (read_data),
          .data         (bank_data[b*DATA_WIDTH+:DATA_WIDTH]),
          .corrected    (bank_corrected[b]),
          .uncorrectable(bank_uncorrectable[b])
      );
    end
  endgenerate

  // error log, one entry per bank read of the previous cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      arrival_reg <= {BANKS{1'b0}};
    end else begin
      arrival_reg <= ram_enable & ~ram_write;
    end
  end

  always @(posedge clk) begin
    arrival_index_reg <= bank_index;
  end

  assign arrival_corrected = arrival_reg & bank_corrected;
  assign arrival_uncorrectable = arrival_reg & bank_uncorrectable;

  integer i;
  always @(*) begin
    corrected_count = 3'd0;
    error_offset = {`PG_DTCM_ADDR_W{1'b0}};
    for (i = BANKS - 1; i >= 0; i = i - 1) begin
      corrected_count = corrected_count + {2'b00, arrival_corrected[i]};
      if (arrival_uncorrectable[i]) begin
        error_offset = {
          arrival_index_reg[i*INDEX_WIDTH+:INDEX_WIDTH], i[BANK_SELECT_WIDTH-1:0], 2'b00
        };
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ecc_count_reg         <= 32'd0;
      ecc_addr_reg          <= {`PG_DTCM_ADDR_W{1'b0}};
      ecc_uncorrectable_reg <= 1'b0;
    end else begin
      ecc_count_reg         <= ecc_count_reg + {29'd0, corrected_count};
      ecc_uncorrectable_reg <= |arrival_uncorrectable;
      if (|arrival_uncorrectable) begin
        ecc_addr_reg <= error_offset;
      end
    end
  end

  assign ecc_count = ecc_count_reg;
  assign ecc_addr = ecc_addr_reg;
  assign ecc_uncorrectable = ecc_uncorrectable_reg;

endmodule
