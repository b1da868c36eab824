// gib_test_excl_id_banks: the monitor monitors one address per {port, ID} across banks (AMBA
//   AXI Protocol Specification, section A7.2, Exclusive accesses: "must monitor only one
//   address for each transaction ID"; Atomics and exclusives unit, Exclusive monitor).
//
// Function: lines A in bank 0 and B in bank 1 (banks by the specification's hash, checked
//   against the package's). Port 0, ID 0x52: exclusive read of 8 bytes of A (EXOKAY); a plain
//   write of new bytes there, same port and ID (OKAY; the pair's own write leaves it armed);
//   exclusive read of 8 bytes of B (EXOKAY: the reservation moves to B); exclusive write of
//   other bytes at A. Expected from the monitor model (gib_ref_excl_cache): not armed for A,
//   so BRESP OKAY and nothing written: a whole-line read of A returns the plain write's bytes.
//   Then an exclusive write at B with the same ID, armed by the model: EXOKAY and written, and
//   B reads back with it. Ends with a read of an ordinary line checked by the reference model.
// Latency, handshakes: prefetcher off; one burst at a time.
class gib_test_excl_id_banks extends gib_test_excl_base;
  localparam logic [7:0] XID = 8'h52;

  function new(gib_tb_env env_i);
    super.new(env_i, "excl_id_banks");
  endfunction

  virtual task run();
    longint        a;
    longint        b;
    logic   [63:0] d;
    bit            ok;
    plain_setup();
    prefetch_off();
    a = la(0, 17, 'h3300) + 16;
    b = la(1, 18, 'h3301) + 40;
    check(spec_bank(a) == 0 && spec_bank(b) == 1, $sformatf(
          "lines %010h and %010h are not in banks 0 and 1", a, b));
    gib_dv_log::info(name, $sformatf(
                     "A %010h in bank %0d, B %010h in bank %0d", a, spec_bank(a), b, spec_bank(b)));
    add_special(a);
    add_special(b);
    excl_read8(0, a, XID, "exclusive read of A", ok);
    if (!ok) return;
    d = cur8(a) ^ 64'h1122_3344_5566_7788;
    plain_write8(0, a, d, XID, "plain write of A, same port and ID", ok);
    if (!ok) return;
    excl_read8(0, b, XID, "exclusive read of B", ok);
    if (!ok) return;
    d = cur8(a) ^ 64'hF0F0_0F0F_FF00_00FF;
    excl_write8(0, a, d, XID, "exclusive write of A after the exclusive read of B", ok);
    if (!ok) return;
    check_line_read(0, a & ~longint'(63), 8'h53, "read of A after its exclusive write");
    d = cur8(b) ^ 64'h0BAD_CAFE_0BAD_CAFE;
    excl_write8(0, b, d, XID, "exclusive write of B", ok);
    if (!ok) return;
    check_line_read(0, b & ~longint'(63), 8'h53, "read of B after its exclusive write");
    model_read(0, la(0, 41, 'h3302), "ordinary line read");
  endtask
endclass
