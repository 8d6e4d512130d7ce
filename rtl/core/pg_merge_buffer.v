`include "pg_defs.vh"

module pg_merge_buffer (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         start,
    input  wire [                  1:0] start_bank,
    input  wire [                 11:0] start_index,
    input  wire [                  3:0] start_mask,
    input  wire [                 31:0] start_data,
    input  wire [`PG_DTCM_BANKS*32-1:0] bank_data,
    input  wire [   `PG_DTCM_BANKS-1:0] bank_uncorrectable,
    input  wire                         write_grant,
    output wire                         busy,
    output wire                         write_pending,
    output wire [                  1:0] bank,
    output wire [                 11:0] index,
    output wire [  `PG_DTCM_WORD_W-1:0] write_data
);

  localparam STATE_FREE = 2'd0;
  localparam STATE_MERGE = 2'd1;
  localparam STATE_WRITE = 2'd2;
  localparam DATA_WIDTH = 32;
  localparam BYTES = 4;

  reg  [           1:0] state_reg;
  reg  [           1:0] state_next;
  reg  [           1:0] bank_reg;
  reg  [          11:0] index_reg;
  reg  [     BYTES-1:0] mask_reg;
  reg  [DATA_WIDTH-1:0] data_reg;
  reg  [DATA_WIDTH-1:0] merged;
  wire [DATA_WIDTH-1:0] old_data;
  wire                  old_uncorrectable;
  wire [ `PG_ECC_W-1:0] check;

  assign old_data = bank_data[bank_reg*DATA_WIDTH+:DATA_WIDTH];
  assign old_uncorrectable = bank_uncorrectable[bank_reg];

  // byte merge over the corrected word
  integer i;
  always @(*) begin
    for (i = 0; i < BYTES; i = i + 1) begin
      merged[i*8+:8] = mask_reg[i] ? data_reg[i*8+:8] : old_data[i*8+:8];
    end
  end

  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      STATE_FREE: begin
        if (start) begin
          state_next = STATE_MERGE;
        end
      end
      STATE_MERGE: begin
        // an uncorrectable word is left as it was
        state_next = old_uncorrectable ? STATE_FREE : STATE_WRITE;
      end
      STATE_WRITE: begin
        if (start) begin
          state_next = STATE_MERGE;
        end else if (write_grant) begin
          state_next = STATE_FREE;
        end
      end
      default: begin
        state_next = STATE_FREE;
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= STATE_FREE;
    end else begin
      state_reg <= state_next;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      bank_reg  <= start_bank;
      index_reg <= start_index;
      mask_reg  <= start_mask;
      data_reg  <= start_data;
    end else if (state_reg == STATE_MERGE) begin
      data_reg <= merged;
    end
  end

  pg_secded_enc u_encode (
      .data (data_reg),
      .check(check)
  );

  assign busy = (state_reg != STATE_FREE);
  assign write_pending = (state_reg == STATE_WRITE);
  assign bank = bank_reg;
  assign index = index_reg;
  assign write_data = {check, data_reg};

endmodule
