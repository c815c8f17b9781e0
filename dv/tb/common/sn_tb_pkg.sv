// =============================================================================
// sn_tb_pkg.sv : testbench helpers shared by all benches
// =============================================================================
package sn_tb_pkg;

  // FNV-1a hash of a readable seed name
  function automatic int unsigned seed_from_name(string name);
    int unsigned hash;
    hash = 32'h811c_9dc5;
    for (int i = 0; i < name.len(); i++) begin
      hash = (hash ^ 32'(name[i])) * 32'h0100_0193;
    end
    return hash;
  endfunction

  // Seed from +seed_name=, with a default per bench
  function automatic int unsigned seed_from_plusargs(string default_name);
    string name;
    if (!$value$plusargs("seed_name=%s", name)) begin
      name = default_name;
    end
    $display("seed_name %s = 0x%08x", name, seed_from_name(name));
    return seed_from_name(name);
  endfunction

endpackage
