`include "pg_defs.vh"

// the crossbar of one core (four initiators, four targets) between free initiators and targets
// that answer in order, the AXI target in order per ID. Three tags ride in bits that no decode
// or firewall rule reads: wdata[0] marks one request beat, addr[0] the first beat of one
// request whose response is followed, and addr[1] every beat of a refused write burst.
// CHECK 0 beat conservation, 1 response order, 2 refused bursts, 3 covers
module pg_xbar_formal #(
    parameter int CHECK = 0
) (
    input logic clk,
    input logic [8*3-1:0] remap_core,
    input logic [3:0] remap_tasks,
    input logic boot_running,
    input logic [0:0] core_halted,
    input logic [0:0] rights_local,
    input logic [0:0] rights_own_ptcm,
    input logic [0:0] rights_master,
    input logic [0:0] rights_host,
    input logic [3:0] s_req_valid,
    input logic [4*`PG_BUS_AW-1:0] s_req_addr,
    input logic [3:0] s_req_write,
    input logic [4*`PG_BUS_LEN_W-1:0] s_req_len,
    input logic [3:0] s_req_last,
    input logic [4*`PG_BUS_DW-1:0] s_req_wdata,
    input logic [4*`PG_BUS_SW-1:0] s_req_wstrb,
    input logic [3:0] s_rsp_ready,
    input logic [3:0] m_req_ready,
    input logic [3:0] m_rsp_valid,
    input logic [4*`PG_BUS_DW-1:0] m_rsp_rdata,
    input logic [4*2-1:0] m_rsp_err,
    input logic [3:0] m_rsp_last,
    input logic [`PG_AXI_ID_W-1:0] m_axi_rsp_id
);

  localparam int NP = 4;
  localparam int AxiTarget = 2;
  localparam int IdW = `PG_AXI_ID_W;
  localparam int LenW = `PG_BUS_LEN_W;
  localparam int KeyW = NP + 2;
  // wdata[0] in the initiator's request slot and in the target's request slice
  localparam int InitMark = 3 + KeyW + NP + `PG_BUS_SW;
  localparam int TargetMark = IdW + `PG_BUS_SW;

  logic rst_n;
  logic [3:0] fw_refused;
  logic [`PG_BUS_AW-1:0] fw_address;
  logic [IdW-1:0] fw_initiator;
  logic [3:0] s_req_ready;
  logic [3:0] s_rsp_valid;
  logic [4*`PG_BUS_DW-1:0] s_rsp_rdata;
  logic [4*2-1:0] s_rsp_err;
  logic [3:0] s_rsp_last;
  logic [3:0] m_req_valid;
  logic [4*`PG_BUS_AW-1:0] m_req_addr;
  logic [3:0] m_req_write;
  logic [4*LenW-1:0] m_req_len;
  logic [3:0] m_req_last;
  logic [4*`PG_BUS_DW-1:0] m_req_wdata;
  logic [4*`PG_BUS_SW-1:0] m_req_wstrb;
  logic [3:0] m_rsp_ready;
  logic [4*IdW-1:0] m_req_id;

  pg_xbar #(
      .NUM_CORES(1)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .remap_core     (remap_core),
      .remap_tasks    (remap_tasks),
      .boot_running   (boot_running),
      .core_halted    (core_halted),
      .rights_local   (rights_local),
      .rights_own_ptcm(rights_own_ptcm),
      .rights_master  (rights_master),
      .rights_host    (rights_host),
      .fw_refused     (fw_refused),
      .fw_address     (fw_address),
      .fw_initiator   (fw_initiator),
      .s_req_valid    (s_req_valid),
      .s_req_ready    (s_req_ready),
      .s_req_addr     (s_req_addr),
      .s_req_write    (s_req_write),
      .s_req_len      (s_req_len),
      .s_req_last     (s_req_last),
      .s_req_wdata    (s_req_wdata),
      .s_req_wstrb    (s_req_wstrb),
      .s_rsp_valid    (s_rsp_valid),
      .s_rsp_ready    (s_rsp_ready),
      .s_rsp_rdata    (s_rsp_rdata),
      .s_rsp_err      (s_rsp_err),
      .s_rsp_last     (s_rsp_last),
      .m_req_valid    (m_req_valid),
      .m_req_ready    (m_req_ready),
      .m_req_addr     (m_req_addr),
      .m_req_write    (m_req_write),
      .m_req_len      (m_req_len),
      .m_req_last     (m_req_last),
      .m_req_wdata    (m_req_wdata),
      .m_req_wstrb    (m_req_wstrb),
      .m_rsp_valid    (m_rsp_valid),
      .m_rsp_ready    (m_rsp_ready),
      .m_rsp_rdata    (m_rsp_rdata),
      .m_rsp_err      (m_rsp_err),
      .m_rsp_last     (m_rsp_last),
      .m_req_id       (m_req_id),
      .m_axi_rsp_id   (m_axi_rsp_id)
  );

  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  assign rst_n = started;

  function automatic logic [IdW-1:0] initiator_id(int port);
    case (port)
      0: return IdW'(0);
      1: return IdW'(8);
      2: return IdW'(16);
      default: return IdW'(17);
    endcase
  endfunction

  // initiator side: burst framing and tags

  logic [NP-1:0] accept;
  logic [NP-1:0] first;
  logic [NP-1:0] burst_open_reg = '0;
  logic [NP-1:0] refused_open_reg = '0;
  logic [NP*LenW-1:0] burst_len_reg;
  logic [NP*LenW-1:0] beat_reg;
  logic [NP-1:0] first_refused;
  logic [NP-1:0] first_error;

  always_comb begin
    for (int i = 0; i < NP; i++) begin
      accept[i] = s_req_valid[i] && s_req_ready[i];
      first[i] = !burst_open_reg[i];
    end
    first_refused[0] = dut.g_init[0].u_initiator.decode_refused;
    first_refused[1] = dut.g_init[1].u_initiator.decode_refused;
    first_refused[2] = dut.g_init[2].u_initiator.decode_refused;
    first_refused[3] = dut.g_init[3].u_initiator.decode_refused;
    first_error[0] = dut.g_init[0].u_initiator.first_error;
    first_error[1] = dut.g_init[1].u_initiator.first_error;
    first_error[2] = dut.g_init[2].u_initiator.first_error;
    first_error[3] = dut.g_init[3].u_initiator.first_error;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      burst_open_reg <= '0;
      refused_open_reg <= '0;
      beat_reg <= '0;
    end else begin
      for (int i = 0; i < NP; i++)
      if (accept[i]) begin
        if (first[i]) begin
          burst_len_reg[i*LenW+:LenW] <= s_req_len[i*LenW+:LenW];
          refused_open_reg[i] <= first_refused[i];
        end
        burst_open_reg[i] <= s_req_write[i] && !s_req_last[i];
        beat_reg[i*LenW+:LenW] <= s_req_last[i] ? '0 : beat_reg[i*LenW+:LenW] + 1'b1;
      end
    end
  end

  // marked request beat and followed request, one of each at most
  logic beat_marked_reg = 1'b0;
  logic followed_reg = 1'b0;
  logic followed_open_reg = 1'b0;
  logic [1:0] followed_port_reg;
  logic [3:0] followed_ahead_reg;
  logic [NP*4-1:0] owed_reg = '0;
  logic [NP-1:0] response_done;
  logic [NP-1:0] response_marked;

  always_comb begin
    for (int i = 0; i < NP; i++) begin
      response_done[i] = s_rsp_valid[i] && s_rsp_ready[i] && s_rsp_last[i];
      response_marked[i] = response_done[i] && s_rsp_rdata[i*`PG_BUS_DW];
    end
  end

  always @(posedge clk) begin
    for (int i = 0; i < NP; i++) begin
      if (accept[i]) begin
        logic refused_beat;
        refused_beat = first[i] ? first_refused[i] : refused_open_reg[i];
        if (first[i]) assume (s_req_write[i] || s_req_last[i]);
        else assume (s_req_write[i] && s_req_len[i*LenW+:LenW] == burst_len_reg[i*LenW+:LenW]);
        if (s_req_write[i]) assume (s_req_last[i] == (beat_reg[i*LenW+:LenW] == (first[i] ?
            s_req_len[i*LenW+:LenW] : burst_len_reg[i*LenW+:LenW])));
        assume (s_req_addr[i*`PG_BUS_AW+1] == refused_beat);
        if (s_req_wdata[i*`PG_BUS_DW]) assume (!beat_marked_reg);
        for (int j = 0; j < i; j++) if (accept[j]) assume (!(s_req_wdata[i*`PG_BUS_DW] && s_req_wdata[j*`PG_BUS_DW]));
        // the followed request is a mapped, accepted one
        if (s_req_addr[i*`PG_BUS_AW]) begin
          assume (first[i] && !followed_reg);
          assume (!first_error[i]);
          for (int j = 0; j < i; j++) if (accept[j]) assume (!s_req_addr[j*`PG_BUS_AW]);
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_marked_reg <= 1'b0;
      followed_reg <= 1'b0;
      followed_open_reg <= 1'b0;
      owed_reg <= '0;
    end else begin
      for (int i = 0; i < NP; i++) begin
        owed_reg[i*4+:4] <= owed_reg[i*4+:4] + 4'(accept[i] && first[i]) - 4'(response_done[i]);
        if (accept[i] && s_req_wdata[i*`PG_BUS_DW]) beat_marked_reg <= 1'b1;
        if (accept[i] && s_req_addr[i*`PG_BUS_AW]) begin
          followed_reg <= 1'b1;
          followed_open_reg <= 1'b1;
          followed_port_reg <= 2'(i);
          followed_ahead_reg <= owed_reg[i*4+:4] - 4'(response_done[i]);
        end
      end
      if (followed_open_reg && response_done[followed_port_reg]) begin
        if (followed_ahead_reg == 0) followed_open_reg <= 1'b0;
        else followed_ahead_reg <= followed_ahead_reg - 4'd1;
      end
    end
  end

  // target side: requests owed a response, in order, and the followed one among them

  logic [NP-1:0] take;
  logic [NP-1:0] finished;
  logic [NP*4-1:0] pending_reg = '0;
  logic [NP-1:0] tagged_reg = '0;
  logic [NP*4-1:0] tagged_ahead_reg;
  logic [IdW-1:0] axi_ids[4];
  logic [4*4-1:0] axi_pending_reg = '0;

  assign axi_ids[0] = IdW'(0);
  assign axi_ids[1] = IdW'(8);
  assign axi_ids[2] = IdW'(16);
  assign axi_ids[3] = IdW'(17);

  always_comb begin
    for (int t = 0; t < NP; t++) begin
      take[t] = m_req_valid[t] && m_req_ready[t];
      finished[t] = m_rsp_valid[t] && m_rsp_ready[t] && m_rsp_last[t];
    end
  end

  // the AXI target answers the ID of its oldest tagged request or any ID with a request owed
  logic [1:0] rsp_slot;
  always_comb begin
    rsp_slot = '0;
    for (int k = 0; k < 4; k++) if (m_axi_rsp_id == axi_ids[k]) rsp_slot = 2'(k);
  end

  logic [1:0] tagged_slot_reg;

  always @(posedge clk) begin
    for (int t = 0; t < NP; t++)
    if (m_rsp_valid[t]) begin
      logic answers_tagged;
      if (t == AxiTarget) begin
        assume (m_axi_rsp_id == axi_ids[rsp_slot]);
        assume (axi_pending_reg[rsp_slot*4+:4] != 0);
        answers_tagged = tagged_reg[t] && tagged_slot_reg == rsp_slot && tagged_ahead_reg[t*4+:4] == 0;
      end else begin
        assume (pending_reg[t*4+:4] != 0);
        answers_tagged = tagged_reg[t] && tagged_ahead_reg[t*4+:4] == 0;
      end
      assume (m_rsp_rdata[t*`PG_BUS_DW] == (answers_tagged && m_rsp_last[t]));
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg <= '0;
      tagged_reg <= '0;
      axi_pending_reg <= '0;
    end else begin
      for (int t = 0; t < NP; t++) begin
        logic request_done;
        logic [1:0] request_slot;
        request_done = take[t] && m_req_last[t];
        request_slot = '0;
        for (int k = 0; k < 4; k++)
        if (m_req_id[t*IdW+:IdW] == axi_ids[k]) request_slot = 2'(k);
        pending_reg[t*4+:4] <= pending_reg[t*4+:4] + 4'(request_done) - 4'(finished[t]);

        if (t == AxiTarget) begin
          for (int k = 0; k < 4; k++)
          axi_pending_reg[k*4+:4] <= axi_pending_reg[k*4+:4] +
              4'(request_done && request_slot == 2'(k)) - 4'(finished[t] && rsp_slot == 2'(k));
          if (take[t] && m_req_addr[t*`PG_BUS_AW]) begin
            tagged_reg[t] <= 1'b1;
            tagged_slot_reg <= request_slot;
            tagged_ahead_reg[t*4+:4] <= axi_pending_reg[request_slot*4+:4] -
                4'(finished[t] && rsp_slot == request_slot);
          end else if (tagged_reg[t] && finished[t] && rsp_slot == tagged_slot_reg) begin
            if (tagged_ahead_reg[t*4+:4] == 0) tagged_reg[t] <= 1'b0;
            else tagged_ahead_reg[t*4+:4] <= tagged_ahead_reg[t*4+:4] - 4'd1;
          end
        end else begin
          if (take[t] && m_req_addr[t*`PG_BUS_AW]) begin
            tagged_reg[t] <= 1'b1;
            tagged_ahead_reg[t*4+:4] <= pending_reg[t*4+:4] - 4'(finished[t]);
          end else if (tagged_reg[t] && finished[t]) begin
            if (tagged_ahead_reg[t*4+:4] == 0) tagged_reg[t] <= 1'b0;
            else tagged_ahead_reg[t*4+:4] <= tagged_ahead_reg[t*4+:4] - 4'd1;
          end
        end
      end
    end
  end

  // where the marked beat is: initiator slots, target slices, delivered, or answered with an error

  logic [3:0] held;
  logic [3:0] delivered_reg = '0;
  logic [3:0] absorbed_reg = '0;
  logic delivered_here;
  logic delivered_elsewhere;

  always_comb begin
    held = '0;
    held += 4'(dut.g_init[0].u_initiator.u_req_slice.main_valid_reg && dut.g_init[0].u_initiator.u_req_slice.main_data_reg[InitMark]);
    held += 4'(dut.g_init[0].u_initiator.u_req_slice.skid_valid_reg && dut.g_init[0].u_initiator.u_req_slice.skid_data_reg[InitMark]);
    held += 4'(dut.g_init[1].u_initiator.u_req_slice.main_valid_reg && dut.g_init[1].u_initiator.u_req_slice.main_data_reg[InitMark]);
    held += 4'(dut.g_init[1].u_initiator.u_req_slice.skid_valid_reg && dut.g_init[1].u_initiator.u_req_slice.skid_data_reg[InitMark]);
    held += 4'(dut.g_init[2].u_initiator.u_req_slice.main_valid_reg && dut.g_init[2].u_initiator.u_req_slice.main_data_reg[InitMark]);
    held += 4'(dut.g_init[2].u_initiator.u_req_slice.skid_valid_reg && dut.g_init[2].u_initiator.u_req_slice.skid_data_reg[InitMark]);
    held += 4'(dut.g_init[3].u_initiator.u_req_slice.main_valid_reg && dut.g_init[3].u_initiator.u_req_slice.main_data_reg[InitMark]);
    held += 4'(dut.g_init[3].u_initiator.u_req_slice.skid_valid_reg && dut.g_init[3].u_initiator.u_req_slice.skid_data_reg[InitMark]);
    held += 4'(dut.g_target[0].u_target.u_req_slice.main_valid_reg && dut.g_target[0].u_target.u_req_slice.main_data_reg[TargetMark]);
    held += 4'(dut.g_target[0].u_target.u_req_slice.skid_valid_reg && dut.g_target[0].u_target.u_req_slice.skid_data_reg[TargetMark]);
    held += 4'(dut.g_target[1].u_target.u_req_slice.main_valid_reg && dut.g_target[1].u_target.u_req_slice.main_data_reg[TargetMark]);
    held += 4'(dut.g_target[1].u_target.u_req_slice.skid_valid_reg && dut.g_target[1].u_target.u_req_slice.skid_data_reg[TargetMark]);
    held += 4'(dut.g_target[2].u_target.u_req_slice.main_valid_reg && dut.g_target[2].u_target.u_req_slice.main_data_reg[TargetMark]);
    held += 4'(dut.g_target[2].u_target.u_req_slice.skid_valid_reg && dut.g_target[2].u_target.u_req_slice.skid_data_reg[TargetMark]);
    held += 4'(dut.g_target[3].u_target.u_req_slice.main_valid_reg && dut.g_target[3].u_target.u_req_slice.main_data_reg[TargetMark]);
    held += 4'(dut.g_target[3].u_target.u_req_slice.skid_valid_reg && dut.g_target[3].u_target.u_req_slice.skid_data_reg[TargetMark]);
  end

  logic [NP-1:0] absorbed_now;
  always_comb begin
    absorbed_now[0] = dut.g_init[0].u_initiator.err_take && dut.g_init[0].u_initiator.head_slot[InitMark];
    absorbed_now[1] = dut.g_init[1].u_initiator.err_take && dut.g_init[1].u_initiator.head_slot[InitMark];
    absorbed_now[2] = dut.g_init[2].u_initiator.err_take && dut.g_init[2].u_initiator.head_slot[InitMark];
    absorbed_now[3] = dut.g_init[3].u_initiator.err_take && dut.g_init[3].u_initiator.head_slot[InitMark];
  end

  logic [1:0] marked_port_reg;
  always @(posedge clk) begin
    for (int i = 0; i < NP; i++) if (accept[i] && s_req_wdata[i*`PG_BUS_DW]) marked_port_reg <= 2'(i);
  end

  always_comb begin
    delivered_here = 1'b0;
    delivered_elsewhere = 1'b0;
    for (int t = 0; t < NP; t++)
    if (take[t] && m_req_wdata[t*`PG_BUS_DW]) begin
      if (m_req_id[t*IdW+:IdW] == initiator_id(int'(marked_port_reg))) delivered_here = 1'b1;
      else delivered_elsewhere = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      delivered_reg <= '0;
      absorbed_reg <= '0;
    end else begin
      delivered_reg <= delivered_reg + 4'(take[0] && m_req_wdata[0]) +
          4'(take[1] && m_req_wdata[`PG_BUS_DW]) + 4'(take[2] && m_req_wdata[2*`PG_BUS_DW]) +
          4'(take[3] && m_req_wdata[3*`PG_BUS_DW]);
      absorbed_reg <= absorbed_reg + 4'(absorbed_now[0]) + 4'(absorbed_now[1]) +
          4'(absorbed_now[2]) + 4'(absorbed_now[3]);
    end
  end

  // properties

  logic [NP-1:0] response_elsewhere;
  always_comb begin
    for (int i = 0; i < NP; i++)
    response_elsewhere[i] = response_marked[i] && (!followed_open_reg || 2'(i) != followed_port_reg);
  end

  always @(posedge clk) begin
    if (started) begin
      if (CHECK == 0) begin
        assert (held + delivered_reg + absorbed_reg == 4'(beat_marked_reg));
        assert (!delivered_elsewhere);
      end
      if (CHECK == 1) begin
        assert (response_elsewhere == '0);
        if (followed_open_reg && response_done[followed_port_reg])
          assert (s_rsp_rdata[followed_port_reg*`PG_BUS_DW] == (followed_ahead_reg == 0));
      end
      if (CHECK == 2) begin
        for (int t = 0; t < NP; t++) assert (!(m_req_valid[t] && m_req_addr[t*`PG_BUS_AW+1]));
      end
      if (CHECK == 3) begin
        cover (delivered_reg == 4'd1 && m_req_valid[AxiTarget]);
        cover (followed_reg && response_marked[followed_port_reg] && followed_ahead_reg == 0 &&
               owed_reg[followed_port_reg*4+:4] == 4'd1);
        cover (absorbed_reg == 4'd1);
        cover (fw_refused != '0);
      end
    end
  end

endmodule
