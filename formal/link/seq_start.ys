# Start every sequence register of both ends at 1020, as after 1,020 flits acked
cd fdl_link_fv
connect -port $driver$u_framer.build_seq_q AD 10'd1020
connect -port $driver$u_replay.next_q AD 10'd1020
connect -port $driver$u_replay.oldest_q AD 10'd1020
connect -port $driver$u_replay.replay_ptr_q AD 10'd1020
connect -port $driver$u_replay.sel_seq_q AD 10'd1020
connect -port $driver$u_replay.last_nak_q.ack_seq AD 10'd1020
connect -port $driver$u_checker.expected_q AD 10'd1020
connect -port $driver$u_checker.hold_next_q AD 10'd1020
connect -port $driver$u_checker.u_hold.release_q AD 10'd1020
cd ..
