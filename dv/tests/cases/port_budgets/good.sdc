# Staging handshake between the sequencer and the result writer, every connection in one row

set clock_period 2604

set unit_signals {
  {650 130 {rsl_slot_seq o_stage} {rsl_result_writer i_stage}}
  {650 130 {rsl_slot_seq o_stage_valid} {rsl_result_writer i_stage_valid}}
  {1000 130 {rsl_result_writer o_direct_room} {rsl_slot_seq i_direct_room}}
  {1000 130 {rsl_result_writer o_handoff_valid} {rsl_slot_seq i_handoff_valid}}
  {650 130 {rsl_result_writer o_handoff} {rsl_slot_seq i_handoff}}
  {1300 130 {rsl_result_writer o_stage_ready} {rsl_slot_seq i_stage_ready}}
  {1300 130 {rsl_slot_seq o_time} {rsl_result_writer i_time}}
}
