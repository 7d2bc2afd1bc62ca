// ----------------------------------------------------------------------------
// dn_tb_pkg.sv
// Shared testbench types, random source and frame record
// ----------------------------------------------------------------------------
package dn_tb_pkg;

  typedef byte unsigned dn_bytes_t[$];

  // --------------------------------------------------------------------------
  // Backpressure modes
  // --------------------------------------------------------------------------
  typedef enum int {
    DN_BP_NONE   = 0,
    DN_BP_RANDOM = 1,
    DN_BP_BURST  = 2,
    DN_BP_RATE   = 3
  } dn_bp_mode_e;

  // --------------------------------------------------------------------------
  // Random source
  // --------------------------------------------------------------------------
  // Each model draws from its own xorshift64* generator, so a run repeats
  // exactly under either simulator whatever the process scheduling order.
  class dn_rand;
    local longint unsigned state;

    function new(longint unsigned seed = 1);
      reseed(seed);
    endfunction

    function void reseed(longint unsigned seed);
      state = seed ^ 64'h9e37_79b9_7f4a_7c15;
      if (state == 0) begin
        state = 64'h1;
      end
      void'(next64());
      void'(next64());
    endfunction

    function longint unsigned next64();
      state = state ^ (state >> 12);
      state = state ^ (state << 25);
      state = state ^ (state >> 27);
      return state * 64'h2545_f491_4f6c_dd1d;
    endfunction

    // 0 to limit - 1
    function int unsigned below(int unsigned limit);
      longint unsigned value;
      if (limit == 0) begin
        return 0;
      end
      value = next64() >> 32;
      return int'(value % longint'(limit));
    endfunction

    // lowest to highest, both included
    function int unsigned range(int unsigned lowest, int unsigned highest);
      if (highest <= lowest) begin
        return lowest;
      end
      return lowest + below(highest - lowest + 1);
    endfunction

    function bit percent(int unsigned chance);
      return below(100) < chance;
    endfunction

    function bit permille(int unsigned chance);
      return below(1000) < chance;
    endfunction

    function byte unsigned next_byte();
      return byte'(next64() >> 56);
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Frame record
  // --------------------------------------------------------------------------
  class dn_frame;
    dn_bytes_t       data;
    longint unsigned first_cycle;
    longint unsigned last_cycle;
    bit              mac_error;
    int unsigned     number;

    function dn_frame copy();
      dn_frame other;
      other             = new();
      other.data        = data;
      other.first_cycle = first_cycle;
      other.last_cycle  = last_cycle;
      other.mac_error   = mac_error;
      other.number      = number;
      return other;
    endfunction
  endclass

  function automatic string bytes_to_hex(dn_bytes_t data, int unsigned limit = 64);
    string text;
    text = "";
    foreach (data[i]) begin
      if (i >= limit) begin
        text = {text, "..."};
        break;
      end
      text = {text, $sformatf("%02x", data[i])};
    end
    return text;
  endfunction

endpackage
