  // data TCM of the default build's netlist: two macros per bank, the second from index 2048
  function automatic logic [38:0] backdoor_get(int core, int bank, int index);
    if (core > 3) return 'x;
    case ({core[1:0], bank[1:0], index[11]})
      5'd0: return dut.\g_core[0].u_core.u_lsu.u_dtcm.g_bank[0].u_ram.g_data_macro.g_macro[0].u_macro .memory[index[10:0]];
      5'd1: return dut.\g_core[0].u_core.u_lsu.u_dtcm.g_bank[0].u_ram.g_data_macro.g_macro[1].u_macro .memory[index[10:0]];
      5'd2: return dut.\g_core[0].u_core.u_lsu.u_dtcm.g_bank[1].u_ram.g_data_macro.g_macro[0].u_macro .memory[index[10:0]];
      5'd3: return dut.\g_core[0].u_core.u_lsu.u_dtcm.g_bank[1].u_ram.g_data_macro.g_macro[1].u_macro .memory[index[10:0]];
      5'd4: return dut.\g_core[0].u_core.u_lsu.u_dtcm.g_bank[2].u_ram.g_data_macro.g_macro[0].u_macro .memory[index[10:0]];
      5'd5: return dut.\g_core[0].u_core.u_lsu.u_dtcm.g_bank[2].u_ram.g_data_macro.g_macro[1].u_macro .memory[index[10:0]];
      5'd6: return dut.\g_core[0].u_core.u_lsu.u_dtcm.g_bank[3].u_ram.g_data_macro.g_macro[0].u_macro .memory[index[10:0]];
      5'd7: return dut.\g_core[0].u_core.u_lsu.u_dtcm.g_bank[3].u_ram.g_data_macro.g_macro[1].u_macro .memory[index[10:0]];
      5'd8: return dut.\g_core[1].u_core.u_lsu.u_dtcm.g_bank[0].u_ram.g_data_macro.g_macro[0].u_macro .memory[index[10:0]];
      5'd9: return dut.\g_core[1].u_core.u_lsu.u_dtcm.g_bank[0].u_ram.g_data_macro.g_macro[1].u_macro .memory[index[10:0]];
      5'd10: return dut.\g_core[1].u_core.u_lsu.u_dtcm.g_bank[1].u_ram.g_data_macro.g_macro[0].u_macro .memory[index[10:0]];
      5'd11: return dut.\g_core[1].u_core.u_lsu.u_dtcm.g_bank[1].u_ram.g_data_macro.g_macro[1].u_macro .memory[index[10:0]];
      5'd12: return dut.\g_core[1].u_core.u_lsu.u_dtcm.g_bank[2].u_ram.g_data_macro.g_macro[0].u_macro .memory[index[10:0]];
      5'd13: return dut.\g_core[1].u_core.u_lsu.u_dtcm.g_bank[2].u_ram.g_data_macro.g_macro[1].u_macro .memory[index[10:0]];
      5'd14: return dut.\g_core[1].u_core.u_lsu.u_dtcm.g_bank[3].u_ram.g_data_macro.g_macro[0].u_macro .memory[index[10:0]];
      5'd15: return dut.\g_core[1].u_core.u_lsu.u_dtcm.g_bank[3].u_ram.g_data_macro.g_macro[1].u_macro .memory[index[10:0]];
      5'd16: return dut.\g_core[2].u_core.u_lsu.u_dtcm.g_bank[0].u_ram.g_data_macro.g_macro[0].u_macro .memory[index[10:0]];
      5'd17: return dut.\g_core[2].u_core.u_lsu.u_dtcm.g_bank[0].u_ram.g_data_macro.g_macro[1].u_macro .memory[index[10:0]];
      5'd18: return dut.\g_core[2].u_core.u_lsu.u_dtcm.g_bank[1].u_ram.g_data_macro.g_macro[0].u_macro .memory[index[10:0]];
      5'd19: return dut.\g_core[2].u_core.u_lsu.u_dtcm.g_bank[1].u_ram.g_data_macro.g_macro[1].u_macro .memory[index[10:0]];
      5'd20: return dut.\g_core[2].u_core.u_lsu.u_dtcm.g_bank[2].u_ram.g_data_macro.g_macro[0].u_macro .memory[index[10:0]];
      5'd21: return dut.\g_core[2].u_core.u_lsu.u_dtcm.g_bank[2].u_ram.g_data_macro.g_macro[1].u_macro .memory[index[10:0]];
      5'd22: return dut.\g_core[2].u_core.u_lsu.u_dtcm.g_bank[3].u_ram.g_data_macro.g_macro[0].u_macro .memory[index[10:0]];
      5'd23: return dut.\g_core[2].u_core.u_lsu.u_dtcm.g_bank[3].u_ram.g_data_macro.g_macro[1].u_macro .memory[index[10:0]];
      5'd24: return dut.\g_core[3].u_core.u_lsu.u_dtcm.g_bank[0].u_ram.g_data_macro.g_macro[0].u_macro .memory[index[10:0]];
      5'd25: return dut.\g_core[3].u_core.u_lsu.u_dtcm.g_bank[0].u_ram.g_data_macro.g_macro[1].u_macro .memory[index[10:0]];
      5'd26: return dut.\g_core[3].u_core.u_lsu.u_dtcm.g_bank[1].u_ram.g_data_macro.g_macro[0].u_macro .memory[index[10:0]];
      5'd27: return dut.\g_core[3].u_core.u_lsu.u_dtcm.g_bank[1].u_ram.g_data_macro.g_macro[1].u_macro .memory[index[10:0]];
      5'd28: return dut.\g_core[3].u_core.u_lsu.u_dtcm.g_bank[2].u_ram.g_data_macro.g_macro[0].u_macro .memory[index[10:0]];
      5'd29: return dut.\g_core[3].u_core.u_lsu.u_dtcm.g_bank[2].u_ram.g_data_macro.g_macro[1].u_macro .memory[index[10:0]];
      5'd30: return dut.\g_core[3].u_core.u_lsu.u_dtcm.g_bank[3].u_ram.g_data_macro.g_macro[0].u_macro .memory[index[10:0]];
      5'd31: return dut.\g_core[3].u_core.u_lsu.u_dtcm.g_bank[3].u_ram.g_data_macro.g_macro[1].u_macro .memory[index[10:0]];
      default: return 'x;
    endcase
  endfunction

  function automatic void backdoor_put(int core, int bank, int index, logic [38:0] value);
    if (core > 3) return;
    case ({core[1:0], bank[1:0], index[11]})
      5'd0: dut.\g_core[0].u_core.u_lsu.u_dtcm.g_bank[0].u_ram.g_data_macro.g_macro[0].u_macro .memory[index[10:0]] = value;
      5'd1: dut.\g_core[0].u_core.u_lsu.u_dtcm.g_bank[0].u_ram.g_data_macro.g_macro[1].u_macro .memory[index[10:0]] = value;
      5'd2: dut.\g_core[0].u_core.u_lsu.u_dtcm.g_bank[1].u_ram.g_data_macro.g_macro[0].u_macro .memory[index[10:0]] = value;
      5'd3: dut.\g_core[0].u_core.u_lsu.u_dtcm.g_bank[1].u_ram.g_data_macro.g_macro[1].u_macro .memory[index[10:0]] = value;
      5'd4: dut.\g_core[0].u_core.u_lsu.u_dtcm.g_bank[2].u_ram.g_data_macro.g_macro[0].u_macro .memory[index[10:0]] = value;
      5'd5: dut.\g_core[0].u_core.u_lsu.u_dtcm.g_bank[2].u_ram.g_data_macro.g_macro[1].u_macro .memory[index[10:0]] = value;
      5'd6: dut.\g_core[0].u_core.u_lsu.u_dtcm.g_bank[3].u_ram.g_data_macro.g_macro[0].u_macro .memory[index[10:0]] = value;
      5'd7: dut.\g_core[0].u_core.u_lsu.u_dtcm.g_bank[3].u_ram.g_data_macro.g_macro[1].u_macro .memory[index[10:0]] = value;
      5'd8: dut.\g_core[1].u_core.u_lsu.u_dtcm.g_bank[0].u_ram.g_data_macro.g_macro[0].u_macro .memory[index[10:0]] = value;
      5'd9: dut.\g_core[1].u_core.u_lsu.u_dtcm.g_bank[0].u_ram.g_data_macro.g_macro[1].u_macro .memory[index[10:0]] = value;
      5'd10: dut.\g_core[1].u_core.u_lsu.u_dtcm.g_bank[1].u_ram.g_data_macro.g_macro[0].u_macro .memory[index[10:0]] = value;
      5'd11: dut.\g_core[1].u_core.u_lsu.u_dtcm.g_bank[1].u_ram.g_data_macro.g_macro[1].u_macro .memory[index[10:0]] = value;
      5'd12: dut.\g_core[1].u_core.u_lsu.u_dtcm.g_bank[2].u_ram.g_data_macro.g_macro[0].u_macro .memory[index[10:0]] = value;
      5'd13: dut.\g_core[1].u_core.u_lsu.u_dtcm.g_bank[2].u_ram.g_data_macro.g_macro[1].u_macro .memory[index[10:0]] = value;
      5'd14: dut.\g_core[1].u_core.u_lsu.u_dtcm.g_bank[3].u_ram.g_data_macro.g_macro[0].u_macro .memory[index[10:0]] = value;
      5'd15: dut.\g_core[1].u_core.u_lsu.u_dtcm.g_bank[3].u_ram.g_data_macro.g_macro[1].u_macro .memory[index[10:0]] = value;
      5'd16: dut.\g_core[2].u_core.u_lsu.u_dtcm.g_bank[0].u_ram.g_data_macro.g_macro[0].u_macro .memory[index[10:0]] = value;
      5'd17: dut.\g_core[2].u_core.u_lsu.u_dtcm.g_bank[0].u_ram.g_data_macro.g_macro[1].u_macro .memory[index[10:0]] = value;
      5'd18: dut.\g_core[2].u_core.u_lsu.u_dtcm.g_bank[1].u_ram.g_data_macro.g_macro[0].u_macro .memory[index[10:0]] = value;
      5'd19: dut.\g_core[2].u_core.u_lsu.u_dtcm.g_bank[1].u_ram.g_data_macro.g_macro[1].u_macro .memory[index[10:0]] = value;
      5'd20: dut.\g_core[2].u_core.u_lsu.u_dtcm.g_bank[2].u_ram.g_data_macro.g_macro[0].u_macro .memory[index[10:0]] = value;
      5'd21: dut.\g_core[2].u_core.u_lsu.u_dtcm.g_bank[2].u_ram.g_data_macro.g_macro[1].u_macro .memory[index[10:0]] = value;
      5'd22: dut.\g_core[2].u_core.u_lsu.u_dtcm.g_bank[3].u_ram.g_data_macro.g_macro[0].u_macro .memory[index[10:0]] = value;
      5'd23: dut.\g_core[2].u_core.u_lsu.u_dtcm.g_bank[3].u_ram.g_data_macro.g_macro[1].u_macro .memory[index[10:0]] = value;
      5'd24: dut.\g_core[3].u_core.u_lsu.u_dtcm.g_bank[0].u_ram.g_data_macro.g_macro[0].u_macro .memory[index[10:0]] = value;
      5'd25: dut.\g_core[3].u_core.u_lsu.u_dtcm.g_bank[0].u_ram.g_data_macro.g_macro[1].u_macro .memory[index[10:0]] = value;
      5'd26: dut.\g_core[3].u_core.u_lsu.u_dtcm.g_bank[1].u_ram.g_data_macro.g_macro[0].u_macro .memory[index[10:0]] = value;
      5'd27: dut.\g_core[3].u_core.u_lsu.u_dtcm.g_bank[1].u_ram.g_data_macro.g_macro[1].u_macro .memory[index[10:0]] = value;
      5'd28: dut.\g_core[3].u_core.u_lsu.u_dtcm.g_bank[2].u_ram.g_data_macro.g_macro[0].u_macro .memory[index[10:0]] = value;
      5'd29: dut.\g_core[3].u_core.u_lsu.u_dtcm.g_bank[2].u_ram.g_data_macro.g_macro[1].u_macro .memory[index[10:0]] = value;
      5'd30: dut.\g_core[3].u_core.u_lsu.u_dtcm.g_bank[3].u_ram.g_data_macro.g_macro[0].u_macro .memory[index[10:0]] = value;
      5'd31: dut.\g_core[3].u_core.u_lsu.u_dtcm.g_bank[3].u_ram.g_data_macro.g_macro[1].u_macro .memory[index[10:0]] = value;
      default: ;
    endcase
  endfunction
