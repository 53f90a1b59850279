dv/unit/lane/lane_tb.sv
dv/props/aq_lane_play_props.sv
dv/unit/lane/lane_bind.sv
