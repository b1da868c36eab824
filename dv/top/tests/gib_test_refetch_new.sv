// gib_test_refetch_new: top-level tests of a refetch (a clean line with an uncorrectable word)
//   of a line that a tracking read meets or an L1 holds (Errors chapter, Error table; Snoop
//   filter and coherent ports chapter: Directory, Decisions at T3) and their names, included
//   in gib_tb_pkg after the tag parity tests (its ACE requester extends theirs).
//
// Function: includes the test classes; new_refetch_test() returns the test of a +test name of
//   this group, null for any other name (gib_tb_pkg::new_test() falls back to it).
// Latency, handshakes: none.
`include "dv/top/tests/gib_test_refetch_base.sv"
`include "dv/top/tests/gib_test_refetch_track_ue.sv"
`include "dv/top/tests/gib_test_refetch_held_shared.sv"
`include "dv/top/tests/gib_test_refetch_held_two.sv"
`include "dv/top/tests/gib_test_refetch_held_unique.sv"
`include "dv/top/tests/gib_test_refetch_ace_wb.sv"
`include "dv/top/tests/gib_test_refetch_partial_wb.sv"
`include "dv/top/tests/gib_test_refetch_excl_armed.sv"
`include "dv/top/tests/gib_test_refetch_fixed_ue.sv"
`include "dv/top/tests/gib_test_refetch_race.sv"
`include "dv/top/tests/gib_test_refetch_probe.sv"
`include "dv/top/tests/gib_test_refetch_probe2.sv"

function automatic gib_test_base new_refetch_test(string name, gib_tb_env env);
  case (name)
    "refetch_track_ue": begin
      gib_test_refetch_track_ue t_refetch_track_ue;
      t_refetch_track_ue = new(env);
      return t_refetch_track_ue;
    end
    "refetch_held_shared": begin
      gib_test_refetch_held_shared t_refetch_held_shared;
      t_refetch_held_shared = new(env);
      return t_refetch_held_shared;
    end
    "refetch_held_two": begin
      gib_test_refetch_held_two t_refetch_held_two;
      t_refetch_held_two = new(env);
      return t_refetch_held_two;
    end
    "refetch_held_unique": begin
      gib_test_refetch_held_unique t_refetch_held_unique;
      t_refetch_held_unique = new(env);
      return t_refetch_held_unique;
    end
    "refetch_partial_wb": begin
      gib_test_refetch_partial_wb t_refetch_partial_wb;
      t_refetch_partial_wb = new(env);
      return t_refetch_partial_wb;
    end
    "refetch_excl_armed": begin
      gib_test_refetch_excl_armed t_refetch_excl_armed;
      t_refetch_excl_armed = new(env);
      return t_refetch_excl_armed;
    end
    "refetch_fixed_ue": begin
      gib_test_refetch_fixed_ue t_refetch_fixed_ue;
      t_refetch_fixed_ue = new(env);
      return t_refetch_fixed_ue;
    end
    "refetch_race": begin
      gib_test_refetch_race t_refetch_race;
      t_refetch_race = new(env);
      return t_refetch_race;
    end
    "refetch_probe": begin
      gib_test_refetch_probe t_refetch_probe;
      t_refetch_probe = new(env);
      return t_refetch_probe;
    end
    "refetch_probe2": begin
      gib_test_refetch_probe2 t_refetch_probe2;
      t_refetch_probe2 = new(env);
      return t_refetch_probe2;
    end
    default: return null;
  endcase
endfunction
