# RUN-STATE LOOKUP
# The run state is selected in the scheduler, and atn_valid_o and atn_slot_o end at its
# attention checks. The scheduler segments are from make synth of atr_sched, and the slot
# flop and the gate are this unit's own.
set rs_slot_delay 130.5
set rs_gate_delay 7.7
set rs_select_delay 587.3
set attn_valid_delay 447.0
set attn_slot_delay 476.9

set_input_delay -max [expr {$rs_slot_delay + $rs_select_delay}] -clock clk [get_ports rs_state_i*]
set_output_delay -max [expr {$rs_select_delay + $rs_gate_delay + $attn_valid_delay}] -clock clk \
  [get_ports rs_slot_o*]
set_output_delay -max $attn_valid_delay -clock clk [get_ports atn_valid_o]
set_output_delay -max $attn_slot_delay -clock clk [get_ports atn_slot_o*]
