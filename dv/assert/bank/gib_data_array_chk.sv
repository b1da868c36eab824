// gib_data_array_chk: checker of gib_data_array on its data RAM ports, bound to every instance.
//
// Checks: the T4 read enables one way (one-hot select); a staged write names one way; at most
//   one data RAM is enabled in a cycle and never for a read in the cycle of a D3 write (the
//   pipeline schedules writes into bubbles); enables are known.
// Latency, handshakes: observes only.
module gib_data_array_chk #(
    parameter string         CONFIG = "datacenter_nvme",
    parameter gib_pkg::cfg_t CFG    = gib_pkg::cfg_by_name(CONFIG)
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    rd_en,
    input logic [CFG.num_ways-1:0] rd_way_oh,
    input logic                    st_en,
    input logic [CFG.num_ways-1:0] st_way_oh,
    input logic                    wr_d3,
    input logic [CFG.num_ways-1:0] ram_ce,
    input logic [CFG.num_ways-1:0] ram_we
);

  a_rd_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> $onehot(rd_way_oh))
  else $error("gib_data_array_chk: read way select %b not one-hot", rd_way_oh);

  a_st_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) st_en |-> $onehot(st_way_oh))
  else $error("gib_data_array_chk: write way select %b not one-hot", st_way_oh);

  a_one_ram :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ram_ce))
  else $error("gib_data_array_chk: more than one data RAM enabled: %b", ram_ce);

  a_no_read_on_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(rd_en && wr_d3))
  else $error("gib_data_array_chk: data RAM read in the cycle of a D3 write");

  // A write whose RAM is not enabled (way powered down or in retention) would be lost
  a_write_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) (ram_we & ~ram_ce) == '0)
  else $error("gib_data_array_chk: D3 write to a RAM that is not enabled: %b", ram_we);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({rd_en, st_en, wr_d3, ram_ce}))
  else $error("gib_data_array_chk: unknown enable");

endmodule

bind gib_data_array gib_data_array_chk #(
    .CFG(CFG)
) u_gib_data_array_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .rd_en    (rd_en),
    .rd_way_oh(rd_way_oh),
    .st_en    (st_en),
    .st_way_oh(st_way_oh),
    .wr_d3    (wr_d3),
    .ram_ce   (ram_ce),
    .ram_we   (ram_we)
);
