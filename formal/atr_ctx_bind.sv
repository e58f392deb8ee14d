// Binds the reject and completed-position checks into the modify and publish stages.
bind atr_ctx_modify atr_ctx_modify_sva u_modify_sva (.*);
bind atr_ctx_publish atr_ctx_publish_sva #(.Paths(Paths)) u_publish_sva (.*);
