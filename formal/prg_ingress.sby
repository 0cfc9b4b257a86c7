[tasks]
slots prove
orders prove
reports prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 20
timeout 900

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS prg_pkg.sv prg_fifo.sv prg_ingress.sv prg_ingress_formal.sv --top prg_ingress_formal
prep -top prg_ingress_formal
slots: chformal -assert -remove prg_ingress_formal/first_beat_at_stage_1 prg_ingress_formal/order_slot_when_valid prg_ingress_formal/order_after_earlier_reports prg_ingress_formal/report_slot_has_report prg_ingress_formal/at_most_three_seen prg_ingress_formal/report_not_before_eligible prg_ingress_formal/report_slot_in_order prg_ingress_formal/report_slot_in_time
orders: chformal -assert -remove prg_ingress_formal/quiet_in_reset prg_ingress_formal/readys_follow_rule prg_ingress_formal/malformed_reports_flagged prg_ingress_formal/at_most_three_waiting prg_ingress_formal/queue_holds_waiting_reports prg_ingress_formal/slots_follow_rule prg_ingress_formal/events_carried_unchanged prg_ingress_formal/beat_marks_match prg_ingress_formal/lookup_on_first_beat prg_ingress_formal/orders_four_slots_apart prg_ingress_formal/report_slot_has_report prg_ingress_formal/at_most_three_seen prg_ingress_formal/report_not_before_eligible prg_ingress_formal/report_slot_in_order prg_ingress_formal/report_slot_in_time
reports: chformal -assert -remove prg_ingress_formal/quiet_in_reset prg_ingress_formal/readys_follow_rule prg_ingress_formal/malformed_reports_flagged prg_ingress_formal/at_most_three_waiting prg_ingress_formal/queue_holds_waiting_reports prg_ingress_formal/slots_follow_rule prg_ingress_formal/events_carried_unchanged prg_ingress_formal/beat_marks_match prg_ingress_formal/lookup_on_first_beat prg_ingress_formal/orders_four_slots_apart prg_ingress_formal/first_beat_at_stage_1 prg_ingress_formal/order_slot_when_valid prg_ingress_formal/order_after_earlier_reports
memory_map
opt_clean

[files]
../rtl/prg_pkg.sv
../rtl/prg_fifo.sv
../rtl/prg_ingress.sv
prg_ingress_formal.sv
