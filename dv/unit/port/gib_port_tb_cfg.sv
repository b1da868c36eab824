// gib_port_tb_cfg: configuration values of the port under test, as the testbench sees them.
//
// Function: the figures of the named configuration and the port index that the model, the
//   driver and the bank stand-in need (data bus bytes, slot counts, banks, partitions, whether
//   the port carries a PC hash), plus the log of check failures shared by every class.
// Latency, handshakes: none (data only).
class gib_port_tb_cfg;
  int unsigned port_index;
  int unsigned bus_bytes;  // slave data bus width in bytes (16 or 8)
  int unsigned rslots;
  int unsigned wslots;
  int unsigned num_banks;
  int unsigned num_parts;
  int unsigned ids_tracked;
  bit pc_port;  // AxUSER[11:0] is the PC context
  longint cyc;  // current cycle (counted at each rising edge after reset)
  // Failure log: count and first failure
  int unsigned errors;
  string first_error;
  int unsigned checks;  // number of individual comparisons made
  bit trace;  // +trace: print every line request, return, R beat and B

  // Random numbers of the whole testbench: one xorshift64 generator seeded by +seed, so that a
  // run is repeatable and independent of the simulator's own generator.
  static longint unsigned rng_state = 64'h9e37_79b9_7f4a_7c15;

  static function void seed_rng(int unsigned seed);
    rng_state = 64'h9e37_79b9_7f4a_7c15 ^ (longint'(seed) * 64'h0000_0100_0000_01b3);
    if (rng_state == 0) rng_state = 1;
    repeat (4) void'(rnd());
  endfunction

  static function int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return int'(rng_state >> 16);
  endfunction

  function new();
    errors      = 0;
    first_error = "";
    checks      = 0;
    cyc         = 0;
    trace       = $test$plusargs("trace");
  endfunction

  function void error(string who, string msg);
    if (errors == 0) first_error = $sformatf("%s: cycle %0d: %s", who, cyc, msg);
    errors++;
    if (errors <= 20) $display("[cycle %0d] ERROR %s: %s", cyc, who, msg);
  endfunction

  function void info(string who, string msg);
    $display("[cycle %0d] %s: %s", cyc, who, msg);
  endfunction

  // Bank of a line: XOR fold of the line address into the low bank bits (architecture, bank
  // hash), written here independently of the package function.
  function int unsigned bank_of(logic [33:0] la);
    logic [1:0] acc;
    acc = '0;
    if (num_banks == 2) begin
      for (int i = 0; i < 34; i++) acc[0] ^= la[i];
    end else if (num_banks == 4) begin
      for (int i = 0; i < 34; i++) acc[i%2] ^= la[i];
    end
    return int'(acc);
  endfunction
endclass
