# RUN-STATE LOOKUPS
# The slots leave flops of the doorbell path and the event lane, and the run state returns
# through a few gates there as atn_valid_i. The far segments are the slower of make synth of
# atr_db and atr_ctx, and the select and the attention checks are this unit's own rs_slot_i
# to rs_state_o and atn_valid_i paths, so the loop is timed whole from either end.
set rs_slot_delay 319.4
set rs_gate_delay 166.9
set rs_select_delay 587.3
set attn_valid_delay 447.0

set_input_delay -max $rs_slot_delay -clock clk [get_ports {rs_slot_i* atn_slot_i*}]
set_output_delay -max [expr {$rs_gate_delay + $attn_valid_delay}] -clock clk \
  [get_ports rs_state_o*]
set_input_delay -max [expr {$rs_slot_delay + $rs_select_delay + $rs_gate_delay}] -clock clk \
  [get_ports atn_valid_i*]
