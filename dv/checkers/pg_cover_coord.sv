module pg_cover_coord (
    input logic       clk,
    input logic       rst_n,
    input logic [4:0] state,
    input logic [1:0] kind,
    input logic       elect_found,
    input logic [3:0] elections,
    input logic       master_lost,
    input logic       choose_none
);

  // states and job kinds of pg_coord_global
  localparam [4:0] S_ELECT = 5'd1;
  localparam [4:0] S_CHOOSE = 5'd5;
  localparam [4:0] S_COMMIT = 5'd13;
  localparam [4:0] S_COMMIT_SWAP = 5'd14;
  localparam [1:0] K_FOREIGN = 2'd0;
  localparam [1:0] K_SPARE = 2'd1;

  c_election :
  cover property (@(posedge clk) disable iff (!rst_n) state == S_ELECT && elect_found && elections == 4'd0);
  c_reelection :
  cover property (@(posedge clk) disable iff (!rst_n) state == S_ELECT && elect_found && elections != 4'd0);
  c_no_master :
  cover property (@(posedge clk) disable iff (!rst_n) state == S_ELECT && !elect_found);
  c_master_lost :
  cover property (@(posedge clk) disable iff (!rst_n) master_lost);
  c_foreign_repair :
  cover property (@(posedge clk) disable iff (!rst_n) state == S_COMMIT && kind == K_FOREIGN);
  c_spare :
  cover property (@(posedge clk) disable iff (!rst_n) state == S_COMMIT && kind == K_SPARE);
  c_swap :
  cover property (@(posedge clk) disable iff (!rst_n) state == S_COMMIT_SWAP);
  c_unassigned :
  cover property (@(posedge clk) disable iff (!rst_n) state == S_CHOOSE && choose_none);

endmodule

bind pg_coord_global pg_cover_coord u_pg_cover_coord (
    .clk        (clk),
    .rst_n      (rst_n),
    .state      (state_reg),
    .kind       (kind_reg),
    .elect_found(elect_found),
    .elections  (elections_reg),
    .master_lost(master_lost),
    .choose_none((spare_reg == '0) && (partner_reg == '0))
);
