// Open-order set of one event at L0: the previous round's final images over the earlier view.
module erd_order_resolve
  import erd_pkg::*;
#(
    localparam int IMAGES = 2  // order lane, report lane
) (
    input logic visit,
    input logic access,
    input logic [WAY_WIDTH-1:0] access_way,

    // VIEW BEFORE THE ROUND W+3 IMAGES
    input way_bits_t                    early_bits,
    input order_entry_t                 early_first_entry,
    input logic         [WAY_WIDTH-1:0] early_first_way,
    input order_entry_t                 early_second_entry,
    input logic         [WAY_WIDTH-1:0] early_second_way,

    // FINAL IMAGES OF ROUND W+3
    input image_bits_t  [IMAGES-1:0] image_bits,
    input order_entry_t [IMAGES-1:0] image_entry,
    input logic                      image_order_later,

    output way_bits_t                    bits,
    output logic                         first_hit,
    output logic         [WAY_WIDTH-1:0] first_way,
    output order_entry_t                 first_entry,
    output logic                         second_hit,
    output logic         [WAY_WIDTH-1:0] second_way,
    output order_entry_t                 second_entry,
    output logic         [WAY_WIDTH-1:0] free_way
);

  localparam int IMAGE_ORDER = 0;
  localparam int IMAGE_REPORT = 1;

  // SOURCE PER WAY
  // Store-to-load forwarding (High-Performance Superscalar CPU: Microarchitecture Analysis and
  // Design, section 8.3): a way takes the younger image of round W+3 when both cover it, else the
  // one that does, else the earlier view.
  logic [WAYS-1:0] from_image;
  logic [WAYS-1:0] from_report;

  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      logic order_covers;
      logic report_covers;
      order_covers = image_bits[IMAGE_ORDER].covers
          && image_bits[IMAGE_ORDER].way == WAY_WIDTH'(way);
      report_covers = image_bits[IMAGE_REPORT].covers
          && image_bits[IMAGE_REPORT].way == WAY_WIDTH'(way);
      from_image[way] = order_covers || report_covers;
      from_report[way] = report_covers && !(order_covers && image_order_later);

      if (!from_image[way]) begin
        bits.valid[way]    = early_bits.valid[way];
        bits.match[way]    = early_bits.match[way];
        bits.place[way]    = early_bits.place[way];
        bits.markable[way] = early_bits.markable[way];
      end else if (from_report[way]) begin
        bits.valid[way]    = image_bits[IMAGE_REPORT].valid;
        bits.match[way]    = image_bits[IMAGE_REPORT].match;
        bits.place[way]    = image_bits[IMAGE_REPORT].place;
        bits.markable[way] = image_bits[IMAGE_REPORT].markable;
      end else begin
        bits.valid[way]    = image_bits[IMAGE_ORDER].valid;
        bits.match[way]    = image_bits[IMAGE_ORDER].match;
        bits.place[way]    = image_bits[IMAGE_ORDER].place;
        bits.markable[way] = image_bits[IMAGE_ORDER].markable;
      end
    end
  end

  // CHOSEN WAYS
  logic [WAYS-1:0] candidates;
  logic [WAYS-1:0] second_candidates;

  always_comb begin
    if (visit) candidates = bits.markable;
    else if (access) candidates = WAYS'(1) << access_way;
    else candidates = bits.match;

    first_way = lowest_way(candidates);
    second_candidates = candidates & ~(WAYS'(1) << first_way);
    second_way = lowest_way(second_candidates);

    free_way = lowest_free_way(bits.valid);
  end

  // A visit finds a way only when its row is held here, by an image or as one of the two ways the
  // earlier view kept. A visit of the same set in round W+3 can take one of those two, and the row
  // of a third way is not known. The visit then marks nothing, and its count of ways left brings the
  // walker back to the set.
  function automatic logic held(input logic [WAY_WIDTH-1:0] way);
    return from_image[way] || way == early_first_way || way == early_second_way;
  endfunction

  assign first_hit  = candidates != '0 && (!visit || held(first_way));
  assign second_hit = second_candidates != '0 && held(second_way);

  // ENTRIES
  // A way the images do not cover holds its earlier row, which the earlier view chose as its first
  // or second candidate.
  function automatic order_entry_t way_entry(input logic [WAY_WIDTH-1:0] way);
    if (from_report[way]) return image_entry[IMAGE_REPORT];
    if (from_image[way]) return image_entry[IMAGE_ORDER];
    if (way == early_second_way && way != early_first_way) return early_second_entry;
    return early_first_entry;
  endfunction

  assign first_entry  = way_entry(first_way);
  assign second_entry = way_entry(second_way);

endmodule
