// Effective coefficient updates handed from ekt_coef_checker to the top-level scoreboard

package ekt_coef_pkg;

  typedef struct {
    string unit;
    int ctx;
    int seq;
    int half;
    int value;
  } ekt_coef_update_t;

  // A testbench that compares the updates with its model sets collect and
  // empties updates and covers every cycle. Other builds leave them alone.
  bit collect;
  ekt_coef_update_t updates[$];
  string covers[$];

  // Contexts whose adaptive frame has a continue decision and no update yet
  bit dividing[string];

  function automatic bit division_pending();
    foreach (dividing[key]) if (dividing[key]) return 1;
    return 0;
  endfunction

  function automatic void clear();
    updates.delete();
    covers.delete();
    foreach (dividing[key]) dividing[key] = 0;
  endfunction

endpackage
