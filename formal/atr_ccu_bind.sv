// Binds the output bound checks into every rate path.
bind atr_ccu atr_ccu_sva u_ccu_sva (.*);
