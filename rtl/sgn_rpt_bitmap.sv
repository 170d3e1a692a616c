// One scheduling bitmap of one port, set and cleared by several sources in the same cycle.
module sgn_rpt_bitmap #(
    parameter  int unsigned WORD_W       = 64,
    parameter  int unsigned NUM_WORDS    = 8,
    parameter  int unsigned NUM_SOURCES  = 3,
    localparam int unsigned BIT_W        = $clog2(WORD_W),
    localparam int unsigned WORD_INDEX_W = (NUM_WORDS > 1) ? $clog2(NUM_WORDS) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM_SOURCES-1:0] op_hit,  // source targets this port and map
    input logic [NUM_SOURCES-1:0] op_set,
    input logic [NUM_SOURCES-1:0][WORD_INDEX_W-1:0] op_word,
    input logic [NUM_SOURCES-1:0][BIT_W-1:0] op_bit,

    output logic [NUM_WORDS-1:0][WORD_W-1:0] bits
);

  // DECODE
  // The bit decode sits here rather than in the parent, so that each decoded bit drives the words
  // of one bitmap only.
  logic [NUM_SOURCES-1:0][WORD_W-1:0] set_onehot;
  logic [NUM_SOURCES-1:0][WORD_W-1:0] clear_onehot;

  always_comb begin
    for (int source = 0; source < int'(NUM_SOURCES); source++) begin
      logic [WORD_W-1:0] onehot;
      onehot = WORD_W'(1) << op_bit[source];
      set_onehot[source] = op_set[source] ? onehot : '0;
      clear_onehot[source] = op_set[source] ? '0 : onehot;
    end
  end

  // WORDS
  // Each word sees at most one operation per source. A clear is applied after the sets, so a clear
  // wins when both sources hit one bit in the same cycle.
  for (genvar word = 0; word < NUM_WORDS; word++) begin : g_word
    logic [NUM_SOURCES-1:0] word_hit;
    logic [WORD_W-1:0] set_bits;
    logic [WORD_W-1:0] clear_bits;

    always_comb begin
      set_bits   = '0;
      clear_bits = '0;
      for (int source = 0; source < int'(NUM_SOURCES); source++) begin
        word_hit[source] = op_hit[source] && (op_word[source] == WORD_INDEX_W'(word));
        if (word_hit[source]) begin
          set_bits   = set_bits | set_onehot[source];
          clear_bits = clear_bits | clear_onehot[source];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        bits[word] <= '0;
      end else if (|word_hit) begin
        bits[word] <= (bits[word] | set_bits) & ~clear_bits;
      end
    end
  end

endmodule
