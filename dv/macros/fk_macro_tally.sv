package fk_macro_tally;
  int unsigned instances = 0;
endpackage
