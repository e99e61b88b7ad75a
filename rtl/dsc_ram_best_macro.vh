// Macro choice shared by the RAM tilings; the including module supplies
// MACRO_COUNT and the functions macro_depth, macro_width and macro_area

  // Pick the macro with the smallest placed area over the whole array. A tie
  // goes to the lower tile count, to keep the output mux small.
  function integer best_macro;
    input integer width;
    input integer depth;
    integer index;
    integer tile_count;
    integer cost;
    integer best_tiles;
    integer best_cost;
    begin
      best_macro = 0;
      best_tiles = 0;
      best_cost  = 0;
      for (index = 0; index < MACRO_COUNT; index = index + 1) begin
        tile_count = ((width + macro_width(index) - 1) / macro_width(index)) *
            ((depth + macro_depth(index) - 1) / macro_depth(index));
        cost = tile_count * macro_area(index);
        if (index == 0 || cost < best_cost || (cost == best_cost && tile_count < best_tiles)) begin
          best_macro = index;
          best_tiles = tile_count;
          best_cost  = cost;
        end
      end
    end
  endfunction
