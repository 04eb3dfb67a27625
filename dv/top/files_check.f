-f dv/top/files.f
dv/formal/miss_merge/vfw_miss_tracker_check.sv
dv/formal/miss_merge/vfw_miss_tracker_bind.sv
