// Reads the active row of a mutant copy from +mutant=ID before the first clock edge.
module lhn_mutant_select;
  initial begin
    int unsigned row;
    if ($value$plusargs("mutant=%d", row)) lhn_mutant_pkg::selected = row;
  end
endmodule

bind lhn_top lhn_mutant_select mutant_select ();
