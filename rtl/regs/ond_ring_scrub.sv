// Check and repair of the held descriptor words before a retry
module ond_ring_scrub #(
    parameter int unsigned WordCount = 32,
    parameter int unsigned MaskWidth = 10
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       load_i,          // a new job takes the register
    input  logic [WordCount-1:0][31:0] load_words_i,
    input  logic [MaskWidth-1:0]       load_masks_i,
    input  logic                       start_i,         // a retry is owed
    input  logic                       offer_i,         // the retry is handed over
    input  logic [WordCount-1:0][31:0] words_i,         // hand-over register
    input  logic [WordCount-1:0]       parity_i,
    input  logic [MaskWidth-1:0]       masks_i,
    input  logic                       masks_parity_i,
    output logic                       ready_o,         // the retry may be handed over
    output logic                       repair_o,        // write the outputs back
    output logic [WordCount-1:0][31:0] words_o,
    output logic [WordCount-1:0]       parity_o,
    output logic [MaskWidth-1:0]       masks_o,
    output logic                       masks_parity_o,
    output logic                       fail_o           // the retry must fail
);

  `include "ond_assert.svh"

  typedef logic [WordCount-1:0] word_mask_t;

  typedef enum logic [1:0] {
    ScrubIdle,
    ScrubCheck,
    ScrubRepair,
    ScrubReady
  } scrub_state_e;

  scrub_state_e                 state_q;
  logic         [         31:0] column_q;  // XOR of the words as fetched
  word_mask_t                   word_bad_q;
  logic         [         31:0] syndrome_q;
  logic                         fail_q;
  logic         [MaskWidth-1:0] masks_copy_n_q;  // inverted
  logic                         masks_copy_parity_q;  // over the true value
  logic                         masks_bad_q;
  logic                         masks_copy_bad_q;

  // COLUMN WORD
  function automatic logic [31:0] column_of(logic [WordCount-1:0][31:0] words);
    logic [31:0] column;
    column = '0;
    for (int unsigned word = 0; word < WordCount; word++) begin
      column ^= words[word];
    end
    return column;
  endfunction

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      column_q <= column_of(load_words_i);
    end
  end

  // MASK COPY
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      masks_copy_n_q      <= '1;
      masks_copy_parity_q <= 1'b0;
    end else if (load_i) begin
      masks_copy_n_q      <= ~load_masks_i;
      masks_copy_parity_q <= ^load_masks_i;
    end
  end

  // CHECK
  word_mask_t word_bad;

  always_comb begin
    for (int unsigned word = 0; word < WordCount; word++) begin
      word_bad[word] = (^words_i[word]) != parity_i[word];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_bad_q       <= '0;
      syndrome_q       <= '0;
      masks_bad_q      <= 1'b0;
      masks_copy_bad_q <= 1'b0;
    end else if (state_q == ScrubCheck) begin
      word_bad_q       <= word_bad;
      syndrome_q       <= column_q ^ column_of(words_i);
      masks_bad_q      <= (^masks_i) != masks_parity_i;
      masks_copy_bad_q <= (^(~masks_copy_n_q)) != masks_copy_parity_q;
    end
  end

  // REPAIR
  // A single failing word with an odd syndrome is put right by the syndrome.
  // A single failing word with a zero syndrome means the parity bit flipped.
  // Every other word pattern names no word that can be trusted. Failing
  // masks are taken from the copy when the copy holds.
  logic one_bad;
  logic syndrome_zero;
  logic fix_word;
  logic fix_parity;
  logic fix_masks;
  logic words_fail;
  logic repair_fail;

  assign one_bad = (word_bad_q != '0) && ((word_bad_q & (word_bad_q - word_mask_t'(1))) == '0);
  assign syndrome_zero = (syndrome_q == '0);
  assign fix_word = one_bad && (^syndrome_q);
  assign fix_parity = one_bad && syndrome_zero;
  assign fix_masks = masks_bad_q && !masks_copy_bad_q;
  assign words_fail = !((word_bad_q == '0) && syndrome_zero) && !fix_word && !fix_parity;
  assign repair_fail = words_fail || (masks_bad_q && masks_copy_bad_q);

  always_comb begin
    for (int unsigned word = 0; word < WordCount; word++) begin
      words_o[word]  = words_i[word] ^ (word_bad_q[word] ? syndrome_q : 32'h0);
      parity_o[word] = parity_i[word] ^ (fix_parity && word_bad_q[word]);
    end
  end

  assign masks_o = fix_masks ? ~masks_copy_n_q : masks_i;
  assign masks_parity_o = fix_masks ? masks_copy_parity_q : masks_parity_i;
  assign repair_o = (state_q == ScrubRepair) && !repair_fail && (fix_word || fix_parity || fix_masks);

  // SEQUENCE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ScrubIdle;
      fail_q  <= 1'b0;
    end else if (load_i) begin
      state_q <= ScrubIdle;
      fail_q  <= 1'b0;
    end else begin
      unique case (state_q)
        ScrubIdle: begin
          if (start_i) begin
            state_q <= ScrubCheck;
            fail_q  <= 1'b0;
          end
        end
        ScrubCheck: state_q <= ScrubRepair;
        ScrubRepair: begin
          state_q <= ScrubReady;
          fail_q  <= repair_fail;
        end
        ScrubReady: begin
          if (offer_i) begin
            state_q <= ScrubIdle;
          end
        end
        default: state_q <= ScrubIdle;
      endcase
    end
  end

  assign ready_o = (state_q == ScrubReady);
  assign fail_o  = fail_q;

  // ASSERTIONS
  `OND_ASSERT(ScrubStartFromIdle, start_i |-> (state_q == ScrubIdle))
  `OND_ASSERT(ScrubOfferWhenReady, offer_i |-> ready_o)
  `OND_ASSERT(ScrubRepairClears, repair_o |=> ((word_bad == '0) && ((^masks_i) == masks_parity_i)))
  `OND_ASSERT(ScrubNoLoadInCheck, load_i |-> (state_q inside {ScrubIdle, ScrubReady}))
  `OND_ASSERT_KNOWN(ScrubControlKnown, 1'b1, {ready_o, repair_o, fail_o})

endmodule
