// Sample pattern, mark and true-time record of the system testbench.
package ctdc_sys_pkg;

  localparam longint unsigned IndexMask = (64'd1 << 53) - 1;
  localparam logic [7:0] Mark = 8'hFF;  // the pattern takes values 0 to 254 only

  typedef struct {
    longint          seen;      // cycle in which the macro presented the result
    int unsigned     epoch;     // counter epoch, advanced at every counter load
    int unsigned     ch;
    bit              ovf;
    longint          cycle;     // testbench cycle of the true time
    logic [47:0]     cnt;       // cycle_o in that cycle
    longint          phase_fs;  // true time after the start of that cycle, 0 to T_ref - 1
    longint unsigned index;     // sample holding the true time on the TDC time base
  } truth_rec_t;

  // Sample of an absolute index on an ADC channel, a 64-bit mix of both reduced modulo 255.
  function automatic logic [7:0] pattern(longint unsigned index, int unsigned ch);
    longint unsigned z;
    z = (index & IndexMask) * 64'h9E37_79B9_7F4A_7C15 + longint'(ch) * 64'hD1B5_4A32_D192_ED03;
    z = z ^ (z >> 29);
    z = z * 64'hBF58_476D_1CE4_E5B9;
    z = z ^ (z >> 32);
    return 8'(z % 255);
  endfunction

endpackage
