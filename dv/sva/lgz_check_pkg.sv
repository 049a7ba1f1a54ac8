// Checker failure count

package lgz_check_pkg;
  // Count every failed check of the checkers and bus models, so that a
  // testbench's final line can fail on an assertion that its own counters miss
  int unsigned failures = 0;

  function automatic void fail();
    failures++;
  endfunction
endpackage
