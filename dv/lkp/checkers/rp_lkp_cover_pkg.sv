// ============================================================================
// rp_lkp_cover_pkg.sv : hit counts of the lookup cover points
// ============================================================================

package rp_lkp_cover_pkg;

  longint unsigned hits[string];

  function automatic void hit(string name);
    if (hits.exists(name)) hits[name]++;
    else hits[name] = 1;
  endfunction

  function automatic longint unsigned count(string name);
    return hits.exists(name) ? hits[name] : 0;
  endfunction

  // One line per cover point hit in this run
  function automatic void report();
    foreach (hits[name]) $display("COVER %s %0d", name, hits[name]);
  endfunction

endpackage
