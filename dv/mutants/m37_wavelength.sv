`include "dsc_widths.vh"
`include "dsc_dba_widths.vh"

module m37_wavelength #(
    parameter integer ALLOCS = 8,
    parameter integer WAVELENGTHS = 2,
    parameter integer RIDE_W = `DSC_DBA_STATE_W + `DSC_DBA_DEMAND_WORD_W + `DSC_WORD_W +
        `DSC_WEIGHT_W + `DSC_CLASS_W + `DSC_PROFILE_W + `DSC_ONU_W + `DSC_ALLOC_ID_W + 2
) (
    input wire clk,
    input wire rst_n,
    input wire [3:0] state,
    input wire clear_start,
    input wire prep_start,
    input wire prep_active,
    input wire prep_clearing,
    input wire [8:0] prep_index,
    input wire [4:1] prep_valid,
    input wire [1:0] prep_p3_wavelength,
    input wire [1:0] prep_p4_wavelength,
    input wire walk_start,
    input wire issue_active,
    input wire [9:1] flow_valid,
    input wire [RIDE_W-1:0] ride[3:9],
    input wire s8_candidate,
    input wire [3:0] s8_select,
    input wire [3:0] s8_update,
    input wire [16:0] capacity[0:3],
    input wire read_pending,
    input wire [`DSC_DBA_STATE_W-1:0] array_data,
    input wire [`DSC_DBA_STATE_W-1:0] read_data,
    input wire [`DSC_DBA_STATE_W-1:0] memory[0:ALLOCS-1]
);
  localparam [3:0] ST_INIT = 4'd0;
  localparam integer WAVELENGTH_LSB = 96;

  reg reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  function in_range;
    input [1:0] wavelength;
    begin
      in_range = wavelength < WAVELENGTHS;
    end
  endfunction

  // The initialization clear has written entry k, or every entry.
  function cleared;
    input integer k;
    begin
      cleared = state != ST_INIT || (!prep_active && !clear_start) ||
          (prep_active && prep_clearing && k < prep_index);
    end
  endfunction

  integer k, lane;
  always @* begin
    if (rst_n && reset_seen) begin
      // Nothing but the clear runs before the initialization ends.
      if (state == ST_INIT) begin
        assert (!prep_start && !walk_start && !issue_active);
        assert (!prep_active || prep_clearing);
        assert (prep_valid == 4'd0 && flow_valid == 9'd0);
      end

      // Every wavelength in the state RAM, on its read path and in the walk
      // is one of the build's wavelengths.
      for (k = 0; k < ALLOCS; k = k + 1) begin
        if (cleared(k)) assert (in_range(memory[k][WAVELENGTH_LSB+:2]));
      end
      if (flow_valid[1]) assert (read_pending && in_range(array_data[WAVELENGTH_LSB+:2]));
      if (flow_valid[2]) assert (in_range(read_data[WAVELENGTH_LSB+:2]));
      for (k = 3; k <= 9; k = k + 1) begin
        if (flow_valid[k]) assert (in_range(ride[k][WAVELENGTH_LSB+:2]));
      end
      if (prep_valid[3]) assert (in_range(prep_p3_wavelength));
      if (prep_valid[4]) assert (in_range(prep_p4_wavelength));

      // So no grant lands above the last wavelength, whose capacity stays 0.
      for (lane = WAVELENGTHS; lane < 4; lane = lane + 1) begin
        if (s8_candidate) assert (!s8_select[lane] && !s8_update[lane]);
        assert (capacity[lane] == 17'd0);
      end
    end
  end
endmodule

bind dsc_dba m37_wavelength #(
    .ALLOCS(ALLOCS),
    .WAVELENGTHS(WAVELENGTHS)
) wavelength_check (
    .clk               (clk),
    .rst_n             (rst_n),
    .state             (control.state_reg),
    .clear_start       (control.clear_start_reg),
    .prep_start        (control.prep_start_reg),
    .prep_active       (prep.active_reg),
    .prep_clearing     (prep.clearing_reg),
    .prep_index        (prep.index_reg),
    .prep_valid        ({prep.p4_valid_reg, prep.p3_valid_reg, prep.p2_valid_reg, prep.p1_valid_reg}),
    .prep_p3_wavelength(prep.p3_wavelength_reg),
    .prep_p4_wavelength(prep.p4_wavelength_reg),
    .walk_start        (control.walk_start_reg),
    .issue_active      (walk.issue_active_reg),
    .flow_valid        (walk.flow_valid_reg),
    .ride              (walk.ride_reg),
    .s8_candidate      (walk.s8_candidate_reg),
    .s8_select         (walk.s8_select_reg),
    .s8_update         (walk.s8_update_reg),
    .capacity          (walk.capacity_reg),
    .read_pending      (state_ram.flops.read_pending_reg),
    .array_data        (state_ram.flops.array_data_reg),
    .read_data         (state_ram.flops.read_data_reg),
    .memory            (state_ram.flops.memory)
);
