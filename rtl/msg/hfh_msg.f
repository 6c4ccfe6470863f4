rtl/msg/hfh_msg_inq.v
rtl/msg/hfh_msg_decq.v
rtl/msg/hfh_msg_window.v
rtl/msg/hfh_msg_done.v
rtl/msg/hfh_msg_lbuf.v
rtl/msg/hfh_msg_split.v
rtl/msg/hfh_msg_lane.v
rtl/msg/hfh_msg_flags.v
rtl/msg/hfh_msg_sched.v
rtl/msg/hfh_msg.v
