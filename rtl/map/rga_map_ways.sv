// Way lookup of one set at stage B and its tag word update at stage D
module rga_map_ways
  import rga_pkg::*;
  import rga_map_pkg::*;
#(
    parameter  int unsigned TAG_WIDTH  = 16,
    localparam int unsigned WORD_WIDTH = WAY_WIDTH + MAP_WAYS * (TAG_WIDTH + 2)
) (
    // Stage B
    input  logic [WORD_WIDTH-1:0] map_ways_word_b,
    input  logic [ TAG_WIDTH-1:0] map_ways_tag_b,
    output logic                  ways_map_hit_b,
    output logic [ WAY_WIDTH-1:0] ways_map_hit_way_b,
    output logic [ WAY_WIDTH-1:0] ways_map_victim_way_b,
    output logic                  ways_map_victim_dirty_b,
    output logic [  MAP_WAYS-1:0] ways_map_dirty_b,
    output logic [ WAY_WIDTH-1:0] ways_map_dirty_way_b,

    // Stage D
    input  logic [WORD_WIDTH-1:0] map_ways_word_d,
    input  logic                  map_ways_install_d,
    input  logic                  map_ways_install_dirty_d,
    input  logic [ TAG_WIDTH-1:0] map_ways_install_tag_d,
    input  logic                  map_ways_scan_d,
    input  logic                  map_ways_scan_clean_d,
    input  logic                  map_ways_scan_drop_d,
    input  logic [ WAY_WIDTH-1:0] map_ways_way_d,
    output logic [WORD_WIDTH-1:0] ways_map_word_next_d
);

  typedef logic [WAY_WIDTH-1:0] way_t;

  typedef struct packed {
    logic valid;
    logic dirty;
    logic [TAG_WIDTH-1:0] tag;
  } way_tag_t;

  typedef struct packed {
    way_t pointer;
    way_tag_t [MAP_WAYS-1:0] way;
  } tag_word_t;

  tag_word_t word_b;
  tag_word_t word_d;
  tag_word_t word_next_d;

  assign word_b = tag_word_t'(map_ways_word_b);
  assign word_d = tag_word_t'(map_ways_word_d);
  assign ways_map_word_next_d = WORD_WIDTH'(word_next_d);

  // Hit, and the victim: the lowest invalid way, else the round-robin pointer
  logic [MAP_WAYS-1:0] hits;

  always_comb begin
    ways_map_hit_b = 1'b0;
    ways_map_hit_way_b = '0;
    ways_map_victim_way_b = word_b.pointer;
    for (int way = 0; way < MAP_WAYS; way++) begin
      hits[way] = word_b.way[way].valid && (word_b.way[way].tag == map_ways_tag_b);
    end
    for (int way = MAP_WAYS - 1; way >= 0; way--) begin
      if (hits[way]) begin
        ways_map_hit_b = 1'b1;
        ways_map_hit_way_b = way_t'(way);
      end
      if (!word_b.way[way].valid) begin
        ways_map_victim_way_b = way_t'(way);
      end
    end
    ways_map_victim_dirty_b = word_b.way[ways_map_victim_way_b].valid &&
        word_b.way[ways_map_victim_way_b].dirty;
  end

  // Dirty ways for a flush scan, lowest first
  always_comb begin
    ways_map_dirty_way_b = '0;
    for (int way = 0; way < MAP_WAYS; way++) begin
      ways_map_dirty_b[way] = word_b.way[way].valid && word_b.way[way].dirty;
    end
    for (int way = MAP_WAYS - 1; way >= 0; way--) begin
      if (ways_map_dirty_b[way]) begin
        ways_map_dirty_way_b = way_t'(way);
      end
    end
  end

  // Tag word update
  always_comb begin
    word_next_d = word_d;
    if (map_ways_install_d) begin
      word_next_d.way[map_ways_way_d].valid = 1'b1;
      word_next_d.way[map_ways_way_d].dirty = map_ways_install_dirty_d;
      word_next_d.way[map_ways_way_d].tag = map_ways_install_tag_d;
      word_next_d.pointer = map_ways_way_d + 1'b1;
    end else if (map_ways_scan_d) begin
      if (map_ways_scan_clean_d) begin
        word_next_d.way[map_ways_way_d].dirty = 1'b0;
      end
      if (map_ways_scan_drop_d) begin
        for (int way = 0; way < MAP_WAYS; way++) begin
          if (!word_d.way[way].dirty) begin
            word_next_d.way[way].valid = 1'b0;
          end
        end
      end
    end else begin
      word_next_d.way[map_ways_way_d].dirty = 1'b1;
    end
  end

endmodule
