`include "pg_defs.vh"

module pg_lsu_checker (
    input logic clk,
    input logic rst_n,
    input logic hold,
    input logic dtcm_ready,
    input logic [1:0] load_valid,
    input logic [2*`PG_REG_IDX_W-1:0] load_rd,
    input logic [2*32-1:0] load_data,
    input logic m_rmt_req_valid,
    input logic m_rmt_req_ready,
    input logic [`PG_BUS_AW-1:0] m_rmt_req_addr,
    input logic m_rmt_req_write,
    input logic [`PG_BUS_LEN_W-1:0] m_rmt_req_len,
    input logic m_rmt_req_last,
    input logic [`PG_BUS_DW-1:0] m_rmt_req_wdata,
    input logic [`PG_BUS_SW-1:0] m_rmt_req_wstrb,
    input logic m_rmt_rsp_ready,
    input logic s_dtcm_req_ready,
    input logic s_dtcm_rsp_valid,
    input logic s_dtcm_rsp_ready,
    input logic [`PG_BUS_DW-1:0] s_dtcm_rsp_rdata,
    input logic [1:0] s_dtcm_rsp_err,
    input logic s_dtcm_rsp_last,
    input logic [1:0] grant,
    input logic [1:0] pending,
    input logic [1:0] port_bank_0,
    input logic [1:0] port_bank_1,
    input logic [1:0] merge_start,
    input logic [1:0] merge_busy,
    input logic [1:0] merge_write_pending,
    input logic [1:0] merge_grant,
    input logic [1:0] merge_bank_0,
    input logic [1:0] merge_bank_1,
    input logic [11:0] merge_index_0,
    input logic [11:0] merge_index_1,
    input logic [`PG_DTCM_BANKS-1:0] bank_enable,
    input logic beat_ready,
    input logic [`PG_DTCM_BANKS-1:0] beat_banks,
    input logic ext_grant,
    input logic [2:0] ext_wait_count,
    input logic [1:0] response_count,
    input logic response_push,
    input logic response_pop,
    input logic remote_busy
);

  localparam int SlotCycles = 8;
  localparam int ResponseDepth = 3;

  int requesters[`PG_DTCM_BANKS];

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // remote request channel
  a_remote_request_stable :
  assert property (m_rmt_req_valid && !m_rmt_req_ready |=> m_rmt_req_valid && $stable(
      m_rmt_req_addr
  ) && $stable(
      m_rmt_req_write
  ) && $stable(
      m_rmt_req_wdata
  ) && $stable(
      m_rmt_req_wstrb
  ));

  a_remote_single_beat :
  assert property (m_rmt_req_valid |-> m_rmt_req_len == '0 && m_rmt_req_last);

  a_remote_holds_pipeline :
  assert property (m_rmt_req_valid || remote_busy |-> hold);

  a_remote_one_in_flight :
  assert property (m_rmt_req_valid |-> remote_busy);

  a_remote_response_expected :
  assert property (m_rmt_rsp_ready |-> remote_busy);

  // external port
  a_external_response_stable :
  assert property (s_dtcm_rsp_valid && !s_dtcm_rsp_ready |=> s_dtcm_rsp_valid && $stable(
      s_dtcm_rsp_rdata
  ) && $stable(
      s_dtcm_rsp_err
  ) && $stable(
      s_dtcm_rsp_last
  ));

  a_external_closed_in_init :
  assert property (!dtcm_ready |-> !s_dtcm_req_ready);

  a_external_queue_no_overflow :
  assert property (response_count == 2'(ResponseDepth) && response_push |-> response_pop);

  a_external_queue_no_underflow :
  assert property (response_count == '0 |-> !response_pop);

  a_external_slot_taken :
  assert property (beat_ready && ext_wait_count == 3'(SlotCycles - 1) |-> ext_grant);

  // bank use
  a_core_waits_for_init :
  assert property (!dtcm_ready |-> grant == '0 && !ext_grant);

  a_grant_pending :
  assert property ((grant & ~pending) == '0);

  always_comb begin
    for (int b = 0; b < `PG_DTCM_BANKS; b++) begin
      requesters[b] = 0;
      if (merge_grant[0] && merge_bank_0 == 2'(b)) requesters[b]++;
      if (merge_grant[1] && merge_bank_1 == 2'(b)) requesters[b]++;
      if (grant[0] && port_bank_0 == 2'(b)) requesters[b]++;
      if (grant[1] && port_bank_1 == 2'(b)) requesters[b]++;
      if (ext_grant && beat_banks[b]) requesters[b]++;
    end
  end

  generate
    for (genvar b = 0; b < `PG_DTCM_BANKS; b++) begin : g_bank
      a_one_access_per_bank :
      assert property (requesters[b] <= 1);
      a_enable_has_owner :
      assert property (dtcm_ready && bank_enable[b] |-> requesters[b] == 1);
    end
  endgenerate

  // merge buffers
  generate
    for (genvar e = 0; e < 2; e++) begin : g_merge
      a_merge_start_free :
      assert property (merge_start[e] |-> !merge_busy[e] || merge_grant[e]);

      a_merge_write_granted :
      assert property (merge_write_pending[e] |-> merge_grant[e]);
    end
  endgenerate

  a_merge_words_distinct :
  assert property (!(merge_busy[0] && merge_busy[1] && merge_bank_0 == merge_bank_1 &&
                     merge_index_0 == merge_index_1));

  a_merge_write_banks_distinct :
  assert property (!(merge_grant[0] && merge_grant[1] && merge_bank_0 == merge_bank_1));

  // load results stay put while the pipeline holds
  a_load_stable :
  assert property (hold |=> $stable(
      load_valid
  ) && $stable(
      load_rd
  ) && (!load_valid[0] || $stable(
      load_data[31:0]
  )) && (!load_valid[1] || $stable(
      load_data[63:32]
  )));

  c_bank_conflict :
  cover property (pending == 2'b11 && port_bank_0 == port_bank_1);
  c_merge_lock :
  cover property (hold && merge_busy != '0);
  c_external_due :
  cover property (beat_ready && ext_wait_count == 3'd5);
  c_external_in_remote_wait :
  cover property (remote_busy && ext_grant);

endmodule

bind pg_lsu pg_lsu_checker u_lsu_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .hold               (hold),
    .dtcm_ready         (dtcm_ready),
    .load_valid         (load_valid),
    .load_rd            (load_rd),
    .load_data          (load_data),
    .m_rmt_req_valid    (m_rmt_req_valid),
    .m_rmt_req_ready    (m_rmt_req_ready),
    .m_rmt_req_addr     (m_rmt_req_addr),
    .m_rmt_req_write    (m_rmt_req_write),
    .m_rmt_req_len      (m_rmt_req_len),
    .m_rmt_req_last     (m_rmt_req_last),
    .m_rmt_req_wdata    (m_rmt_req_wdata),
    .m_rmt_req_wstrb    (m_rmt_req_wstrb),
    .m_rmt_rsp_ready    (m_rmt_rsp_ready),
    .s_dtcm_req_ready   (s_dtcm_req_ready),
    .s_dtcm_rsp_valid   (s_dtcm_rsp_valid),
    .s_dtcm_rsp_ready   (s_dtcm_rsp_ready),
    .s_dtcm_rsp_rdata   (s_dtcm_rsp_rdata),
    .s_dtcm_rsp_err     (s_dtcm_rsp_err),
    .s_dtcm_rsp_last    (s_dtcm_rsp_last),
    .grant              (grant),
    .pending            (pending),
    .port_bank_0        (port_bank[0]),
    .port_bank_1        (port_bank[1]),
    .merge_start        ({grant[1] && ex2_subword_reg[1], grant[0] && ex2_subword_reg[0]}),
    .merge_busy         (merge_busy),
    .merge_write_pending(merge_write_pending),
    .merge_grant        (merge_grant),
    .merge_bank_0       (merge_bank[0]),
    .merge_bank_1       (merge_bank[1]),
    .merge_index_0      (merge_index[0]),
    .merge_index_1      (merge_index[1]),
    .bank_enable        (bank_enable),
    .beat_ready         (beat_ready),
    .beat_banks         (beat_banks),
    .ext_grant          (ext_grant),
    .ext_wait_count     (u_ext.wait_count_reg),
    .response_count     (u_ext.response_count_reg),
    .response_push      (u_ext.push),
    .response_pop       (u_ext.pop),
    .remote_busy        (remote_busy_reg)
);
