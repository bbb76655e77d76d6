// Test plan cover points of job completion.
module cit_track_cover
  import cit_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic track_regs_bus_error,
    input logic track_regs_nonfinite,
    input logic track_record_error,
    input logic [NUM_JOB_TAGS-1:0] kvq_cmd_nonfinite
);

  nonfinite_input_c :
  cover property (@(posedge clk) disable iff (!rst_n) kvq_cmd_nonfinite != '0);

  nonfinite_status_c :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(track_regs_nonfinite));

  bus_error_status_c :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(track_regs_bus_error));

  record_write_error_c :
  cover property (@(posedge clk) disable iff (!rst_n) track_record_error);

endmodule

bind cit_cmd_track cit_track_cover u_track_cover (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .track_regs_bus_error   (track_regs_bus_error),
    .track_regs_nonfinite   (track_regs_nonfinite),
    .track_record_error     (track_record_error),
    .kvq_cmd_nonfinite      (kvq_cmd_nonfinite)
);

