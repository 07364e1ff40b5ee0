// Store roles and zero flags between the scheduler and the syndrome store.
interface cfec_store_ctrl_if;
  import cfec_pkg::*;

  store_t leading_store;  // takes the row syndromes of the filling block
  store_t accumulator_store;  // takes its column contributions
  logic clear;  // clear_store is zeroed at this edge
  store_t clear_store;
  logic [STORES-1:0] zero;  // all entries zero as a read two slots earlier saw them

  modport scheduler(output leading_store, accumulator_store, clear, clear_store, input zero);
  modport store(input leading_store, accumulator_store, clear, clear_store, output zero);
endinterface
