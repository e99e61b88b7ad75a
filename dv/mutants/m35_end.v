module harness #(
    parameter integer ONUS = 4
) (
    input wire clk,
    input wire rst_n,
    input wire start,
    input wire [31:0] build_frame,
    input wire [15:0] cfg_frame_length,
    input wire [ONUS-1:0] cfg_onu_moving,
    input wire [ONUS*16-1:0] cfg_onu_tune_need,
    input wire list_choice_valid,
    input wire [31:0] list_choice_frame,
    input wire [1:0] list_choice_source,
    input wire record_valid,
    input wire [127:0] record_data
);
  wire pin_hold;
  wire [ONUS*16-1:0] blackout_end;

  // Every signal of the two copies is matched and asserted equal
  joined core (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .clear_start({4{start}}),
      .build_frame(build_frame),
      .cfg_frame_length(cfg_frame_length),
      .cfg_onu_moving(cfg_onu_moving),
      .cfg_onu_tune_need(cfg_onu_tune_need),
      .list_choice_valid(list_choice_valid),
      .list_choice_frame(list_choice_frame),
      .list_choice_source(list_choice_source),
      .record_valid(record_valid),
      .record_data(record_data),
      .pin_hold(pin_hold),
      .blackout_end(blackout_end)
  );
endmodule
