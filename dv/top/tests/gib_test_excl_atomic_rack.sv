// gib_test_excl_atomic_rack: AXI5 atomics on a coherent port take no RACK (integration
//   chapter, s_rack: one pulse per read, in the order of the reads' last R beats; AMBA ACE:
//   RACK acknowledges a read transaction, and an atomic is a write transaction that returns R
//   data; Snoop filter and coherent ports chapter, Port implementation, completion queue).
//
// Function: SNP_CTRL.EN set, port 0 driven by its L1 model, which pulses RACK in the cycle
//   after each read's RLAST handshake and none for atomics (rack_delay_max 0, rack_atomic 0).
//   Twelve AtomicLoad ADD of 8 bytes (AWATOP 0x20) at one address of a line Q that no L1
//   holds, shareable and non-shareable alternately, one after another, each with a random
//   addend: each must complete within a bound with OKAY on B and R and return the old value
//   that gib_ref_atomic computes from the test's image of Q (chained over the twelve). Then a
//   load of the L1 (ReadShared of an ordinary line, with its RACK) must complete and return
//   memory's bytes (also checked by the coherence checker), and Q read through the DMA port
//   must hold the image. Prints the cycles each atomic took.
// Latency, handshakes: one operation at a time.
class gib_test_excl_atomic_rack extends gib_test_excl_base;
  localparam int unsigned N_ATOMIC = 12;
  localparam logic [5:0] ATOP_LDADD = 6'b100000;

  function new(gib_tb_env env_i);
    super.new(env_i, "excl_atomic_rack");
  endfunction

  // Waits for operation o of the L1 of port 0, at most WAIT_CYCLES cycles
  task wait_l1_op(gib_ace_l1_op o, string what, output bit ok);
    longint n;
    n = 0;
    while (!o.done && n < WAIT_CYCLES) begin
      env.cycles(1);
      n++;
    end
    ok = o.done;
    check(ok, $sformatf(
          "%s: not completed within %0d cycles (%s)", what, WAIT_CYCLES, env.l1[0].state()));
  endtask

  virtual task run();
    gib_ace_l1                    l1a;
    gib_ace_l1_op                 o;
    gib_ref_atomic::res_t         r;
    longint                       q;
    longint                       a;
    longint                       z;
    logic                 [ 63:0] addend;
    logic                 [511:0] wd;
    logic                 [ 63:0] exp_old;
    bit                           ok;
    int unsigned                  done_n;
    string                        what;
    setup(4'hF);
    prefetch_off();
    l1a                = env.l1[0];
    l1a.rack_delay_max = 0;
    l1a.rack_atomic    = 1'b0;
    q                  = la(0, 33, 'h3600);
    a                  = q + 16;
    add_special(q);
    done_n = 0;
    for (int unsigned k = 0; k < N_ATOMIC; k++) begin
      what = $sformatf("atomic %0d of %0d (shareable)", k + 1, N_ATOMIC);
      if (k % 2 == 1) what = $sformatf("atomic %0d of %0d (non-shareable)", k + 1, N_ATOMIC);
      addend = {$urandom, $urandom};
      wd = '0;
      wd[(a%64)*8+:64] = addend;
      r = gib_ref_atomic::compute(ATOP_LDADD, 3'd3, 6'(a % 64), 6'(a % 64 + 7), img_line(q), wd);
      exp_old = r.rdata[(a%64)*8+:64];
      o = l1a.queue_op(gib_ace_l1_op::OP_ATOMIC, a, 8, 512'(addend));
      o.atop = ATOP_LDADD;
      o.nonshare = (k % 2 == 1);
      wait_l1_op(o, what, ok);
      if (!ok) begin
        gib_dv_log::info(name, $sformatf("%0d of %0d atomics completed", done_n, N_ATOMIC));
        return;
      end
      done_n++;
      gib_dv_log::info(name, $sformatf(
                       "%s: old %016h (expected %016h), resp %0d, %0d cycles",
                       what,
                       o.data[63:0],
                       exp_old,
                       o.resp,
                       o.t_done - o.t_queued
                       ));
      check(o.resp == OKAY && r.bresp == gib_pkg::RESP_OKAY, $sformatf(
            "%s: response %0d, expected OKAY", what, o.resp));
      check(o.data[63:0] == exp_old, $sformatf(
            "%s: returned %016h, expected %016h", what, o.data[63:0], exp_old));
      for (int unsigned bt = 0; bt < 64; bt++) img[q+bt] = r.new_line[bt*8+:8];
    end
    gib_dv_log::info(name, $sformatf("%0d of %0d atomics completed", done_n, N_ATOMIC));
    // A read after the atomics: it needs R, which a completion queue full of atomics holds
    z = la(1 % env.cfg.num_banks, 34, 'h3601) + 8;
    o = l1a.queue_op(gib_ace_l1_op::OP_LOAD, z, 8, '0);
    wait_l1_op(o, "load after the atomics", ok);
    if (!ok) return;
    gib_dv_log::info(
        name, $sformatf(
        "load after the atomics: %016h in %0d cycles", o.data[63:0], o.t_done - o.t_queued));
    for (int unsigned bt = 0; bt < 8; bt++)
      check(o.data[bt*8+:8] == gib_dv_agents_pkg::gib_axi_mem_slave::init_byte(z + bt), $sformatf(
            "load after the atomics: byte %0d reads %02h, expected memory's %02h",
            bt,
            o.data[bt*8+:8],
            gib_dv_agents_pkg::gib_axi_mem_slave::init_byte(
                z + bt
            )
            ));
    model_read(dma_port(), la(0, 44, 'h3602), "ordinary line read");
    snoop_end();
    check_line_read(dma_port(), q, 8'h65, "read-back of the atomics' line");
  endtask
endclass
