// The row whose fault is active in a copy of the tree that holds the faults of several
// top-level mutant rows, each behind a choice on this number (see schemata.py). Zero,
// or a number of no row, leaves the copy's design unmutated. Mutant copies only; the
// product never reads it.
package lhn_mutant_pkg;
  int unsigned selected = 0;
endpackage
