`include "pg_defs.vh"

module pg_lsu #(
    parameter CORE_ID = 0
) (
    input wire clk,
    input wire rst_n,
    output wire hold,
    input wire [1:0] mem_valid,
    input wire [2*3-1:0] mem_op,
    input wire [2*32-1:0] mem_base,
    input wire [2*32-1:0] mem_offset,
    input wire [2*32-1:0] mem_store_data,
    input wire [2*`PG_REG_IDX_W-1:0] mem_rd,
    output wire [1:0] load_valid,
    output wire [2*`PG_REG_IDX_W-1:0] load_rd,
    output wire [2*32-1:0] load_data,
    output wire [31:0] perf_hold_bank,
    output wire [31:0] perf_hold_merge,
    output wire [31:0] perf_hold_remote,
    output wire [31:0] perf_hold_ext,
    output wire [31:0] ecc_count,
    output wire [15:0] ecc_addr,
    output wire ecc_uncorrectable,
    output wire bus_error,
    output wire dtcm_ready,
    output wire m_rmt_req_valid,
    input wire m_rmt_req_ready,
    output wire [`PG_BUS_AW-1:0] m_rmt_req_addr,
    output wire m_rmt_req_write,
    output wire [`PG_BUS_LEN_W-1:0] m_rmt_req_len,
    output wire m_rmt_req_last,
    output wire [`PG_BUS_DW-1:0] m_rmt_req_wdata,
    output wire [`PG_BUS_SW-1:0] m_rmt_req_wstrb,
    input wire m_rmt_rsp_valid,
    output wire m_rmt_rsp_ready,
    input wire [`PG_BUS_DW-1:0] m_rmt_rsp_rdata,
    input wire [2-1:0] m_rmt_rsp_err,
    input wire m_rmt_rsp_last,
    input wire s_dtcm_req_valid,
    output wire s_dtcm_req_ready,
    input wire [`PG_BUS_AW-1:0] s_dtcm_req_addr,
    input wire s_dtcm_req_write,
    input wire [`PG_BUS_LEN_W-1:0] s_dtcm_req_len,
    input wire s_dtcm_req_last,
    input wire [`PG_BUS_DW-1:0] s_dtcm_req_wdata,
    input wire [`PG_BUS_SW-1:0] s_dtcm_req_wstrb,
    output wire s_dtcm_rsp_valid,
    input wire s_dtcm_rsp_ready,
    output wire [`PG_BUS_DW-1:0] s_dtcm_rsp_rdata,
    output wire [2-1:0] s_dtcm_rsp_err,
    output wire s_dtcm_rsp_last
);

  localparam PORTS = 2;
  localparam BANKS = `PG_DTCM_BANKS;
  localparam DATA_WIDTH = 32;
  localparam WORD_WIDTH = `PG_DTCM_WORD_W;
  localparam INDEX_WIDTH = 12;
  localparam BANK_WIDTH = 2;
  localparam OP_WIDTH = 3;
  localparam BYTES = 4;
  localparam REG_WIDTH = `PG_REG_IDX_W;

  // ex1 address and store data
  reg  [       DATA_WIDTH-1:0] ex1_address              [0:PORTS-1];
  reg  [            BYTES-1:0] ex1_mask                 [0:PORTS-1];
  reg  [       DATA_WIDTH-1:0] ex1_store_word           [0:PORTS-1];
  reg                          ex1_load                 [0:PORTS-1];
  reg                          ex1_subword              [0:PORTS-1];
  wire [        `PG_ECC_W-1:0] ex1_check                [0:PORTS-1];

  // ex2 stage
  reg  [            PORTS-1:0] ex2_valid_reg;
  reg  [            PORTS-1:0] ex2_done_reg;
  reg  [       DATA_WIDTH-1:0] ex2_address_reg          [0:PORTS-1];
  reg  [         OP_WIDTH-1:0] ex2_op_reg               [0:PORTS-1];
  reg  [        REG_WIDTH-1:0] ex2_rd_reg               [0:PORTS-1];
  reg  [            BYTES-1:0] ex2_mask_reg             [0:PORTS-1];
  reg  [       DATA_WIDTH-1:0] ex2_store_word_reg       [0:PORTS-1];
  reg  [        `PG_ECC_W-1:0] ex2_check_reg            [0:PORTS-1];
  reg  [            PORTS-1:0] ex2_remote_reg;
  reg  [            PORTS-1:0] ex2_load_reg;
  reg  [            PORTS-1:0] ex2_subword_reg;
  reg  [       DATA_WIDTH-1:0] ex2_word_reg             [0:PORTS-1];

  // load read arriving from a bank
  reg  [            PORTS-1:0] arrival_reg;
  reg  [            PORTS-1:0] arrival_in_ex2_reg;
  reg  [       BANK_WIDTH-1:0] arrival_bank_reg         [0:PORTS-1];
  wire [       DATA_WIDTH-1:0] arrival_data             [0:PORTS-1];

  // ex3 stage
  reg  [            PORTS-1:0] ex3_valid_reg;
  reg  [            PORTS-1:0] ex3_direct_reg;
  reg  [         OP_WIDTH-1:0] ex3_op_reg               [0:PORTS-1];
  reg  [        REG_WIDTH-1:0] ex3_rd_reg               [0:PORTS-1];
  reg  [                  1:0] ex3_byte_reg             [0:PORTS-1];
  reg  [       DATA_WIDTH-1:0] ex3_word_reg             [0:PORTS-1];
  reg  [       DATA_WIDTH-1:0] ex3_load_data            [0:PORTS-1];

  // remote port
  reg                          remote_request_valid_reg;
  reg                          remote_busy_reg;
  reg                          remote_port_reg;
  reg  [       `PG_BUS_AW-1:0] remote_addr_reg;
  reg                          remote_write_reg;
  reg  [       `PG_BUS_DW-1:0] remote_wdata_reg;
  reg  [       `PG_BUS_SW-1:0] remote_wstrb_reg;
  reg                          bus_error_reg;

  reg  [                 31:0] hold_bank_count_reg;
  reg  [                 31:0] hold_merge_count_reg;
  reg  [                 31:0] hold_remote_count_reg;
  reg  [                 31:0] hold_ext_count_reg;

  // arbitration
  wire [       BANK_WIDTH-1:0] port_bank                [0:PORTS-1];
  wire [      INDEX_WIDTH-1:0] port_index               [0:PORTS-1];
  wire [            PORTS-1:0] pending;
  wire [            PORTS-1:0] local_try;
  wire [            PORTS-1:0] order_ok;
  wire [            PORTS-1:0] lock;
  wire [            PORTS-1:0] entry_ok;
  wire [            PORTS-1:0] bank_taken;
  wire [            PORTS-1:0] grant;
  wire [            PORTS-1:0] remote_start;
  wire [            PORTS-1:0] remote_response;
  wire                         first_port;
  wire                         second_port;
  wire                         second_ok;
  wire                         advance;
  wire [            BANKS-1:0] merge_banks;
  wire [            BANKS-1:0] core_banks;
  wire [            BANKS-1:0] due_banks;
  wire                         ext_lock;
  wire                         ext_grant;
  wire                         response_accepted;
  wire [       DATA_WIDTH-1:0] response_word;
  wire                         cause_remote;
  wire                         cause_ext;
  wire                         cause_merge;

  // merge buffers
  wire [            PORTS-1:0] merge_busy;
  wire [            PORTS-1:0] merge_write_pending;
  wire [            PORTS-1:0] merge_grant;
  wire [       BANK_WIDTH-1:0] merge_bank               [0:PORTS-1];
  wire [      INDEX_WIDTH-1:0] merge_index              [0:PORTS-1];
  wire [       WORD_WIDTH-1:0] merge_write_data         [0:PORTS-1];

  // external port
  wire                         beat_ready;
  wire                         beat_due;
  wire                         beat_write;
  wire [      INDEX_WIDTH-1:0] beat_index;
  wire [            BANKS-1:0] beat_banks;
  wire [ BANKS*WORD_WIDTH-1:0] beat_write_data;

  // banks
  reg  [            BANKS-1:0] bank_enable;
  reg  [            BANKS-1:0] bank_write;
  reg  [BANKS*INDEX_WIDTH-1:0] bank_index;
  reg  [ BANKS*WORD_WIDTH-1:0] bank_write_data;
  wire [ BANKS*DATA_WIDTH-1:0] bank_data;
  wire [            BANKS-1:0] bank_uncorrectable;

  wire                         remote_port;
  reg  [       DATA_WIDTH-1:0] remote_aligned;
  wire                         unused_inputs;

  // responses are single beats, and the core number is not needed here
  assign unused_inputs = ^{m_rmt_rsp_last, CORE_ID[0]};

  genvar p;
  integer i;
  integer b;

  // ex1: address generation and store encoding
  generate
    for (p = 0; p < PORTS; p = p + 1) begin : g_ex1
      wire [  OP_WIDTH-1:0] op;
      wire [DATA_WIDTH-1:0] store_data;

      assign op = mem_op[p*OP_WIDTH+:OP_WIDTH];
      assign store_data = mem_store_data[p*DATA_WIDTH+:DATA_WIDTH];

      always @(*) begin
        ex1_address[p] = mem_base[p*DATA_WIDTH+:DATA_WIDTH] + mem_offset[p*DATA_WIDTH+:DATA_WIDTH];
        ex1_load[p] = (op == `PG_MEM_LDW) || (op == `PG_MEM_LDH) || (op == `PG_MEM_LDHU) ||
            (op == `PG_MEM_LDB) || (op == `PG_MEM_LDBU);
        ex1_subword[p] = (op == `PG_MEM_STH) || (op == `PG_MEM_STB);
        case (op)
          `PG_MEM_LDH, `PG_MEM_LDHU, `PG_MEM_STH: begin
            ex1_mask[p] = ex1_address[p][1] ? 4'b1100 : 4'b0011;
            ex1_store_word[p] = {2{store_data[15:0]}};
          end
          `PG_MEM_LDB, `PG_MEM_LDBU, `PG_MEM_STB: begin
            ex1_mask[p] = 4'b0001 << ex1_address[p][1:0];
            ex1_store_word[p] = {4{store_data[7:0]}};
          end
          default: begin
            ex1_mask[p] = 4'b1111;
            ex1_store_word[p] = store_data;
          end
        endcase
      end

      pg_secded_enc u_encode (
          .data (store_data),
          .check(ex1_check[p])
      );
    end
  endgenerate

  // ex2 arbitration, from registered state only
  generate
    for (p = 0; p < PORTS; p = p + 1) begin : g_arbitrate
      assign port_bank[p] = ex2_address_reg[p][3:2];
      assign port_index[p] = ex2_address_reg[p][`PG_DTCM_ADDR_W-1:4];
      assign pending[p] = ex2_valid_reg[p] && !ex2_done_reg[p];
      assign local_try[p] = pending[p] && !ex2_remote_reg[p] && dtcm_ready;
      assign lock[p] = (merge_busy[0] && (merge_bank[0] == port_bank[p]) &&
                        (merge_index[0] == port_index[p])) ||
          (merge_busy[1] && (merge_bank[1] == port_bank[p]) && (merge_index[1] == port_index[p]));
      assign entry_ok[p] = !ex2_subword_reg[p] || !merge_busy[p] || merge_grant[p];
      assign bank_taken[p] = merge_banks[port_bank[p]] || due_banks[port_bank[p]];
      assign grant[p] = local_try[p] && order_ok[p] && !bank_taken[p] && !lock[p] && entry_ok[p];
      assign remote_start[p] = pending[p] && ex2_remote_reg[p] && order_ok[p] && dtcm_ready &&
          !remote_busy_reg;
      assign remote_response[p] = response_accepted && (remote_port_reg == p);
    end
  endgenerate

  // bundle order: loads first, then stores in slot order
  assign first_port = ex2_valid_reg[1] && ex2_load_reg[1] && !(ex2_valid_reg[0] && ex2_load_reg[0]);
  assign second_port = !first_port;
  assign second_ok = !pending[first_port] ||
      (!ex2_remote_reg[first_port] && !ex2_remote_reg[second_port] &&
       (port_bank[first_port] != port_bank[second_port]));
  assign order_ok[0] = first_port ? second_ok : 1'b1;
  assign order_ok[1] = first_port ? 1'b1 : second_ok;

  // merge write-backs take their banks first. Two of them never meet on one bank, because
  // their reads were in different cycles or on different banks.
  assign merge_grant = merge_write_pending;

  assign due_banks = beat_due ? beat_banks : {BANKS{1'b0}};

  generate
    genvar g;
    for (g = 0; g < BANKS; g = g + 1) begin : g_bank_use
      assign merge_banks[g] = (merge_grant[0] && (merge_bank[0] == g)) ||
          (merge_grant[1] && (merge_bank[1] == g));
      assign core_banks[g] = (grant[0] && (port_bank[0] == g)) || (grant[1] && (port_bank[1] == g));
    end
  endgenerate

  assign ext_lock = (merge_busy[0] && (merge_index[0] == beat_index) && beat_banks[merge_bank[0]]) ||
      (merge_busy[1] && (merge_index[1] == beat_index) && beat_banks[merge_bank[1]]);
  assign ext_grant = beat_ready && !ext_lock && ((beat_banks & (merge_banks | core_banks)) == 0);

  assign hold = |(pending & ~grant);
  assign advance = !hold;

  // bank requests, at most one requester per bank
  always @(*) begin
    bank_enable = {BANKS{1'b0}};
    bank_write = {BANKS{1'b0}};
    bank_index = {BANKS * INDEX_WIDTH{1'b0}};
    bank_write_data = {BANKS * WORD_WIDTH{1'b0}};
    for (b = 0; b < BANKS; b = b + 1) begin
      for (i = 0; i < PORTS; i = i + 1) begin
        if (merge_grant[i] && (merge_bank[i] == b[BANK_WIDTH-1:0])) begin
          bank_enable[b] = 1'b1;
          bank_write[b] = 1'b1;
          bank_index[b*INDEX_WIDTH+:INDEX_WIDTH] = merge_index[i];
          bank_write_data[b*WORD_WIDTH+:WORD_WIDTH] = merge_write_data[i];
        end
        if (grant[i] && (port_bank[i] == b[BANK_WIDTH-1:0])) begin
          bank_enable[b] = 1'b1;
          bank_write[b] = !ex2_load_reg[i] && !ex2_subword_reg[i];
          bank_index[b*INDEX_WIDTH+:INDEX_WIDTH] = port_index[i];
          bank_write_data[b*WORD_WIDTH+:WORD_WIDTH] = {ex2_check_reg[i], ex2_store_word_reg[i]};
        end
      end
      if (ext_grant && beat_banks[b]) begin
        bank_enable[b] = 1'b1;
        bank_write[b] = beat_write;
        bank_index[b*INDEX_WIDTH+:INDEX_WIDTH] = beat_index;
        bank_write_data[b*WORD_WIDTH+:WORD_WIDTH] = beat_write_data[b*WORD_WIDTH+:WORD_WIDTH];
      end
    end
  end

  pg_dtcm u_dtcm (
      .clk               (clk),
      .rst_n             (rst_n),
      .bank_enable       (bank_enable),
      .bank_write        (bank_write),
      .bank_index        (bank_index),
      .bank_write_data   (bank_write_data),
      .bank_data         (bank_data),
      .bank_uncorrectable(bank_uncorrectable),
      .dtcm_ready        (dtcm_ready),
      .ecc_count         (ecc_count),
      .ecc_addr          (ecc_addr),
      .ecc_uncorrectable (ecc_uncorrectable)
  );

  // sub-word store merges
  generate
    for (p = 0; p < PORTS; p = p + 1) begin : g_merge
      pg_merge_buffer u_merge (
          .clk               (clk),
          .rst_n             (rst_n),
          .start             (grant[p] && ex2_subword_reg[p]),
          .start_bank        (port_bank[p]),
          .start_index       (port_index[p]),
          .start_mask        (ex2_mask_reg[p]),
          .start_data        (ex2_store_word_reg[p]),
          .bank_data         (bank_data),
          .bank_uncorrectable(bank_uncorrectable),
          .write_grant       (merge_grant[p]),
          .busy              (merge_busy[p]),
          .write_pending     (merge_write_pending[p]),
          .bank              (merge_bank[p]),
          .index             (merge_index[p]),
          .write_data        (merge_write_data[p])
      );
    end
  endgenerate

  pg_dtcm_ext u_ext (
      .clk               (clk),
      .rst_n             (rst_n),
      .dtcm_ready        (dtcm_ready),
      .s_dtcm_req_valid  (s_dtcm_req_valid),
      .s_dtcm_req_ready  (s_dtcm_req_ready),
      .s_dtcm_req_addr   (s_dtcm_req_addr),
      .s_dtcm_req_write  (s_dtcm_req_write),
      .s_dtcm_req_len    (s_dtcm_req_len),
      .s_dtcm_req_last   (s_dtcm_req_last),
      .s_dtcm_req_wdata  (s_dtcm_req_wdata),
      .s_dtcm_req_wstrb  (s_dtcm_req_wstrb),
      .s_dtcm_rsp_valid  (s_dtcm_rsp_valid),
      .s_dtcm_rsp_ready  (s_dtcm_rsp_ready),
      .s_dtcm_rsp_rdata  (s_dtcm_rsp_rdata),
      .s_dtcm_rsp_err    (s_dtcm_rsp_err),
      .s_dtcm_rsp_last   (s_dtcm_rsp_last),
      .beat_ready        (beat_ready),
      .beat_due          (beat_due),
      .beat_write        (beat_write),
      .beat_index        (beat_index),
      .beat_banks        (beat_banks),
      .beat_write_data   (beat_write_data),
      .grant             (ext_grant),
      .bank_data         (bank_data),
      .bank_uncorrectable(bank_uncorrectable)
  );

  // ex2 stage registers
  always @(posedge clk) begin
    if (!rst_n) begin
      ex2_valid_reg <= {PORTS{1'b0}};
      ex2_done_reg  <= {PORTS{1'b0}};
    end else if (advance) begin
      ex2_valid_reg <= mem_valid;
      ex2_done_reg  <= {PORTS{1'b0}};
    end else begin
      ex2_done_reg <= ex2_done_reg | grant | remote_response;
    end
  end

  generate
    for (p = 0; p < PORTS; p = p + 1) begin : g_ex2
      always @(posedge clk) begin
        if (advance) begin
          ex2_address_reg[p]    <= ex1_address[p];
          ex2_op_reg[p]         <= mem_op[p*OP_WIDTH+:OP_WIDTH];
          ex2_rd_reg[p]         <= mem_rd[p*REG_WIDTH+:REG_WIDTH];
          ex2_mask_reg[p]       <= ex1_mask[p];
          ex2_store_word_reg[p] <= ex1_store_word[p];
          ex2_check_reg[p]      <= ex1_check[p];
          ex2_remote_reg[p]     <= |ex1_address[p][DATA_WIDTH-1:`PG_DTCM_ADDR_W];
          ex2_load_reg[p]       <= ex1_load[p];
          ex2_subword_reg[p]    <= ex1_subword[p];
        end
      end

      // load word read or answered before the stage moves on
      always @(posedge clk) begin
        if (remote_response[p]) begin
          ex2_word_reg[p] <= (m_rmt_rsp_err == `PG_RSP_OKAY) ? response_word : {DATA_WIDTH{1'b0}};
        end else if (arrival_reg[p] && arrival_in_ex2_reg[p]) begin
          ex2_word_reg[p] <= arrival_data[p];
        end
      end

      always @(posedge clk) begin
        arrival_bank_reg[p] <= port_bank[p];
      end

      assign arrival_data[p] = bank_data[arrival_bank_reg[p]*DATA_WIDTH+:DATA_WIDTH];
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      arrival_reg        <= {PORTS{1'b0}};
      arrival_in_ex2_reg <= {PORTS{1'b0}};
    end else begin
      arrival_reg        <= grant & ex2_load_reg;
      arrival_in_ex2_reg <= {PORTS{hold}};
    end
  end

  // ex3 stage
  always @(posedge clk) begin
    if (!rst_n) begin
      ex3_valid_reg  <= {PORTS{1'b0}};
      ex3_direct_reg <= {PORTS{1'b0}};
    end else if (advance) begin
      ex3_valid_reg  <= ex2_valid_reg & ex2_load_reg;
      ex3_direct_reg <= grant & ex2_load_reg;
    end else begin
      ex3_direct_reg <= {PORTS{1'b0}};
    end
  end

  generate
    for (p = 0; p < PORTS; p = p + 1) begin : g_ex3
      wire [DATA_WIDTH-1:0] word;
      wire [          15:0] half;
      wire [           7:0] byte_value;

      always @(posedge clk) begin
        if (advance) begin
          ex3_op_reg[p] <= ex2_op_reg[p];
          ex3_rd_reg[p] <= ex2_rd_reg[p];
          ex3_byte_reg[p] <= ex2_address_reg[p][1:0];
          ex3_word_reg[p] <= (arrival_reg[p] && arrival_in_ex2_reg[p]) ? arrival_data[p] :
              ex2_word_reg[p];
        end else if (ex3_direct_reg[p]) begin
          // the bank may serve another access while this load is held
          ex3_word_reg[p] <= arrival_data[p];
        end
      end

      assign word = ex3_direct_reg[p] ? arrival_data[p] : ex3_word_reg[p];
      assign half = ex3_byte_reg[p][1] ? word[31:16] : word[15:0];
      assign byte_value = word[ex3_byte_reg[p]*8+:8];

      always @(*) begin
        case (ex3_op_reg[p])
          `PG_MEM_LDH:  ex3_load_data[p] = {{16{half[15]}}, half};
          `PG_MEM_LDHU: ex3_load_data[p] = {16'd0, half};
          `PG_MEM_LDB:  ex3_load_data[p] = {{24{byte_value[7]}}, byte_value};
          `PG_MEM_LDBU: ex3_load_data[p] = {24'd0, byte_value};
          default:      ex3_load_data[p] = word;
        endcase
      end

      assign load_valid[p] = ex3_valid_reg[p];
      assign load_rd[p*REG_WIDTH+:REG_WIDTH] = ex3_rd_reg[p];
      assign load_data[p*DATA_WIDTH+:DATA_WIDTH] = ex3_load_data[p];
    end
  endgenerate

  // remote port, one beat in flight
  assign response_accepted = m_rmt_rsp_valid && remote_busy_reg;
  assign response_word = m_rmt_rsp_rdata[remote_addr_reg[3:2]*DATA_WIDTH+:DATA_WIDTH];

  always @(posedge clk) begin
    if (!rst_n) begin
      remote_request_valid_reg <= 1'b0;
      remote_busy_reg          <= 1'b0;
      bus_error_reg            <= 1'b0;
    end else begin
      if (|remote_start) begin
        remote_request_valid_reg <= 1'b1;
        remote_busy_reg          <= 1'b1;
      end else begin
        if (m_rmt_req_ready) begin
          remote_request_valid_reg <= 1'b0;
        end
        if (response_accepted) begin
          remote_busy_reg <= 1'b0;
        end
      end
      bus_error_reg <= response_accepted && (m_rmt_rsp_err != `PG_RSP_OKAY);
    end
  end

  // word and halfword accesses drop the low address bits
  assign remote_port = remote_start[1];

  always @(*) begin
    remote_aligned = ex2_address_reg[remote_port];
    case (ex2_op_reg[remote_port])
      `PG_MEM_LDW, `PG_MEM_STW: remote_aligned[1:0] = 2'b00;
      `PG_MEM_LDH, `PG_MEM_LDHU, `PG_MEM_STH: remote_aligned[0] = 1'b0;
      default: ;
    endcase
  end

  always @(posedge clk) begin
    if (|remote_start) begin
      remote_port_reg <= remote_port;
      remote_addr_reg <= remote_aligned;
      remote_write_reg <= !ex2_load_reg[remote_port];
      remote_wdata_reg <= {4{ex2_store_word_reg[remote_port]}};
      remote_wstrb_reg <= {12'd0, ex2_mask_reg[remote_port]} <<
          (ex2_address_reg[remote_port][3:2] * BYTES);
    end
  end

  assign m_rmt_req_valid = remote_request_valid_reg;
  assign m_rmt_req_addr = remote_addr_reg;
  assign m_rmt_req_write = remote_write_reg;
  assign m_rmt_req_len = {`PG_BUS_LEN_W{1'b0}};
  assign m_rmt_req_last = 1'b1;
  assign m_rmt_req_wdata = remote_wdata_reg;
  assign m_rmt_req_wstrb = remote_wstrb_reg;
  assign m_rmt_rsp_ready = remote_busy_reg;
  assign bus_error = bus_error_reg;

  // hold cycles by cause
  assign cause_remote = |(pending & ex2_remote_reg);
  assign cause_ext = (local_try[0] && due_banks[port_bank[0]]) ||
      (local_try[1] && due_banks[port_bank[1]]);
  assign cause_merge = |(local_try & (lock | ~entry_ok)) ||
      (local_try[0] && merge_banks[port_bank[0]]) || (local_try[1] && merge_banks[port_bank[1]]);

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_bank_count_reg   <= 32'd0;
      hold_merge_count_reg  <= 32'd0;
      hold_remote_count_reg <= 32'd0;
      hold_ext_count_reg    <= 32'd0;
    end else if (hold) begin
      if (cause_remote) begin
        hold_remote_count_reg <= hold_remote_count_reg + 1'b1;
      end else if (cause_ext) begin
        hold_ext_count_reg <= hold_ext_count_reg + 1'b1;
      end else if (cause_merge) begin
        hold_merge_count_reg <= hold_merge_count_reg + 1'b1;
      end else begin
        hold_bank_count_reg <= hold_bank_count_reg + 1'b1;
      end
    end
  end

  assign perf_hold_bank = hold_bank_count_reg;
  assign perf_hold_merge = hold_merge_count_reg;
  assign perf_hold_remote = hold_remote_count_reg;
  assign perf_hold_ext = hold_ext_count_reg;

endmodule
