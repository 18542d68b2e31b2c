// Testbench utilities

typedef byte unsigned bytes_t[];
typedef byte unsigned byte_q_t[$];

int unsigned abz_error_count = 0;
int unsigned abz_error_limit = 30;

// Report a check failure and keep going
function automatic void abz_error(string msg);
  abz_error_count++;
  $display("ERROR: %s", msg);
  if (abz_error_count >= abz_error_limit) begin
    $display("TEST FAILED: %0d errors, stopping", abz_error_count);
    $fatal(1, "error limit reached");
  end
endfunction

// Report a failure that ends the test at once
function automatic void abz_fatal(string msg);
  abz_error_count++;
  $display("ERROR: %s", msg);
  $display("TEST FAILED: %s", msg);
  $fatal(1, "fatal check");
endfunction

// Choose between two strings (a ternary of two literals would be a packed vector)
function automatic string abz_pick(bit cond, string when_true, string when_false);
  return cond ? when_true : when_false;
endfunction

function automatic void abz_info(string msg);
  $display("[%0t] %s", $time, msg);
endfunction

// Deterministic generator, independent of the simulator's own
class abz_rng;
  longint unsigned state;

  function new(longint unsigned seed);
    state = seed ^ 64'h9e37_79b9_7f4a_7c15;
    if (state == 0) state = 64'h1;
    void'(next());
  endfunction

  function longint unsigned next();
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    return state * 64'h2545_f491_4f6c_dd1d;
  endfunction

  // Uniform in lo..hi inclusive
  function longint unsigned range(longint unsigned lo, longint unsigned hi);
    if (hi <= lo) return lo;
    return lo + (next() >> 8) % (hi - lo + 1);
  endfunction

  function bit chance(int unsigned pct);
    if (pct >= 100) return 1'b1;
    return ((next() >> 16) % 100) < pct;
  endfunction

  function byte unsigned byte_val();
    return byte'(next() >> 40);
  endfunction
endclass

// Checksums of a whole array
function automatic int unsigned abz_crc32(input bytes_t data);
  if (data.size() == 0) return 0;
  return abz_zlib_dpi_pkg::crc32_bytes(data);
endfunction

function automatic int unsigned abz_adler32(input bytes_t data);
  if (data.size() == 0) return 1;
  return abz_zlib_dpi_pkg::adler32_bytes(data);
endfunction

function automatic string abz_err_name(byte unsigned code);
  err_e e;
  e = err_e'(code);
  if (e.name() == "") return $sformatf("0x%02h", code);
  return e.name();
endfunction

// First differing byte, or -1
function automatic longint abz_first_diff(const ref bytes_t a, const ref bytes_t b);
  int unsigned n;
  n = a.size() < b.size() ? a.size() : b.size();
  for (int unsigned i = 0; i < n; i++) begin
    if (a[i] != b[i]) return i;
  end
  if (a.size() != b.size()) return n;
  return -1;
endfunction
