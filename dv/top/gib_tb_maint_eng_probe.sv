// gib_tb_maint_eng_probe: testbench probe of gib_maint_engine for the top-level maintenance
//   tests.
//
// Function: bound to gib_maint_engine (bind below), which runs on the free-running clk. It
//   counts every clk cycle into gib_tb_maint_obs::cyc (the time base of every maintenance
//   probe) and records the cycle in which a software command is taken (cmd_valid and
//   cmd_ready) and the cycle of its done pulse.
// Timing: samples at the rising clk edge (the values of the cycle that ends there).
module gib_tb_maint_eng_probe (
    // Clock and reset of the bound engine
    input logic clk,
    input logic rst_n,
    // Command from the register block and its completion
    input logic cmd_valid,
    input logic cmd_ready,
    input logic done
);
  always @(posedge clk) begin
    gib_tb_pkg::gib_tb_maint_obs::cyc++;
    if (rst_n && cmd_valid && cmd_ready) begin
      gib_tb_pkg::gib_tb_maint_obs::cmd_cyc = gib_tb_pkg::gib_tb_maint_obs::cyc;
      gib_tb_pkg::gib_tb_maint_obs::cmds++;
    end
    if (rst_n && done) begin
      gib_tb_pkg::gib_tb_maint_obs::done_cyc = gib_tb_pkg::gib_tb_maint_obs::cyc;
      gib_tb_pkg::gib_tb_maint_obs::dones++;
    end
  end
endmodule

bind gib_maint_engine gib_tb_maint_eng_probe u_gib_tb_maint_eng_probe (
    .clk      (clk),
    .rst_n    (rst_n),
    .cmd_valid(cmd_valid),
    .cmd_ready(cmd_ready),
    .done     (done)
);
