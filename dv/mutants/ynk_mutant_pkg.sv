// Mutant selection
package ynk_mutant_pkg;

  // Read the mutant number once, before any process starts
  function automatic int selected();
    int id;
    if (!$value$plusargs("ynk_mutant=%d", id)) id = 0;
    return id;
  endfunction

  int id = selected();

endpackage
