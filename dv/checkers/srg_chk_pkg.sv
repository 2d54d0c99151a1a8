// Srirangam-FTN checker failure count

package srg_chk_pkg;

  // Count the failed assertions of every checker in the run
  int unsigned failures = 0;

endpackage
