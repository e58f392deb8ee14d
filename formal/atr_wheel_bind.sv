// Binds the node accounting checks into every calendar wheel.

// The progress check is left out unless a build whose tests meet the progress proof's
// assumptions sets ATR_WHEEL_PROGRESS to its bound.
`ifndef ATR_WHEEL_PROGRESS
`define ATR_WHEEL_PROGRESS 0
`endif

bind atr_wheel atr_wheel_sva #(
    .Flows        (Flows),
    .ProgressBound(`ATR_WHEEL_PROGRESS),
    .CheckContract(1'b1)
) u_wheel_sva (
    .*,
    .free_count_i    (($clog2(2 * Flows) + 1)'(u_free.ram_count_q) +
                      ($clog2(2 * Flows) + 1)'(u_free.out_count_q) +
                      ($clog2(2 * Flows) + 1)'(u_free.inflight_q)),
    .alloc_i         (ins_take),
    .alloc_node_i    (free_node),
    .free_push_i     (free_push),
    .free_push_node_i(free_push_node)
);
