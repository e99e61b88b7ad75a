module harness #(
    parameter integer ONUS = 4,
    parameter integer ALLOCS = 8,
    parameter integer FH_ALLOCS = 2,
    parameter integer WEIGHT_SUM_W = 11,
    parameter integer WAVELENGTHS = 2
) (
    input wire clk,
    input wire rst_n,
    input wire list_begin,
    input wire [WAVELENGTHS*17-1:0] list_capacity,
    input wire walk_start,
    input wire [1:0] walk_kind,
    input wire [1:0] walk_class,
    input wire [WAVELENGTHS*16-1:0] walk_share,
    input wire [WAVELENGTHS-1:0] walk_share_valid,
    input wire [WAVELENGTHS-1:0] list_used,
    input wire [8:0] walk_first,
    input wire [ONUS-1:0] cfg_onu_active,
    input wire [15:0] cfg_poll_words,
    input wire [15:0] cfg_poll_interval,
    input wire [39:0] cfg_profile_overhead,
    input wire [71:0] alloc_rd_data,
    input wire [24:0] demand_read_data,
    input wire [108:0] state_read_data,
    input wire [WAVELENGTHS*$clog2(ALLOCS-FH_ALLOCS+1)-1:0] region_base
);
  wire [3:0] used_gold, used_gate, capacity_zero;

  joined core (
      .clk(clk), .rst_n(rst_n), .list_begin(list_begin), .list_capacity(list_capacity),
      .walk_start(walk_start), .walk_kind(walk_kind), .walk_class(walk_class),
      .walk_share(walk_share), .walk_share_valid(walk_share_valid), .list_used(list_used),
      .walk_first(walk_first), .cfg_onu_active(cfg_onu_active), .cfg_poll_words(cfg_poll_words),
      .cfg_poll_interval(cfg_poll_interval), .cfg_profile_overhead(cfg_profile_overhead),
      .alloc_rd_data(alloc_rd_data), .demand_read_data(demand_read_data),
      .state_read_data(state_read_data), .region_base(region_base),
      .\used_reg_gold (used_gold), .\used_reg_gate (used_gate),
      .\capacity_zero_gold (capacity_zero)
  );

  // CAPACITY ABOVE THE LAST WAVELENGTH
  // The guarantee, proved on the whole DBA, is that these capacities stay 0.
  // A used bit there then cannot decide whether a walk stops.
  integer lane;
  always @* begin
    for (lane = WAVELENGTHS; lane < 4; lane = lane + 1) begin
      assume (capacity_zero[lane]);
    end
  end

  // USED BITS OF THE BUILD'S OWN WAVELENGTHS
  always @* begin
    for (lane = 0; lane < WAVELENGTHS; lane = lane + 1) begin
      assert (used_gold[lane] == used_gate[lane]);
    end
  end
endmodule
