// Binds the node accounting checks into every calendar wheel.
bind atr_wheel atr_wheel_sva #(
    .Flows        (Flows),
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
