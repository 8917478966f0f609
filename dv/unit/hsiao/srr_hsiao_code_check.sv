// Hsiao code checks for one code

module srr_hsiao_code_check #(
    parameter int unsigned InfoWidth   = 32,
    parameter int unsigned CheckWidth  = 7,
    parameter int unsigned RandomWords = 200,
    parameter int unsigned RandomPairs = 200000
) (
    output logic done_o,
    output int   errors_o
);

  import srr_pkg::*;

  localparam int unsigned CodeWidth = InfoWidth + CheckWidth;

  typedef logic [InfoWidth-1:0] info_t;
  typedef logic [CheckWidth-1:0] check_t;

  logic           [InfoWidth-1:0][CheckWidth-1:0] columns;

  info_t                                          enc_info;
  check_t                                         enc_check;
  info_t                                          dec_info_in;
  check_t                                         dec_check_in;
  info_t                                          dec_info_out;
  check_t                                         dec_check_out;
  check_t                                         dec_syndrome;
  srr_ecc_class_e                                 dec_class;

  // Hold done low from before time 0, so that the testbench never reads a random initial high
  logic                                           done = 1'b0;

  if (InfoWidth == 67) begin : g_journal
    assign columns = srr_hsiao_pkg::HsiaoJournalColumns;
  end else begin : g_checkpoint
    assign columns = srr_hsiao_pkg::HsiaoCheckpointColumns;
  end

  srr_hsiao_enc #(
      .InfoWidth (InfoWidth),
      .CheckWidth(CheckWidth)
  ) u_enc (
      .info_i (enc_info),
      .check_o(enc_check)
  );

  srr_hsiao_dec #(
      .InfoWidth (InfoWidth),
      .CheckWidth(CheckWidth)
  ) u_dec (
      .info_i     (dec_info_in),
      .check_i    (dec_check_in),
      .info_o     (dec_info_out),
      .check_o    (dec_check_out),
      .syndrome_o (dec_syndrome),
      .ecc_class_o(dec_class)
  );

  // Column of a code-word position: info bits first, then the unit columns of the check bits
  function automatic check_t code_column(int unsigned position);
    if (position < InfoWidth) return columns[position];
    return check_t'(1) << (position - InfoWidth);
  endfunction

  // Check bits as the sum of the columns of the set info bits
  function automatic check_t reference_check(info_t info);
    check_t check = '0;
    for (int unsigned bit_index = 0; bit_index < InfoWidth; bit_index++) begin
      if (info[bit_index]) check ^= columns[bit_index];
    end
    return check;
  endfunction

  function automatic info_t random_info();
    info_t info;
    for (int unsigned word = 0; word * 32 < InfoWidth; word++) begin
      info = (info << 32) | info_t'($urandom);
    end
    return info;
  endfunction

  function automatic logic [CodeWidth-1:0] flip_mask(int unsigned position);
    return (CodeWidth)'(1) << position;
  endfunction

  task automatic report(string what);
    errors_o++;
    if (errors_o <= 10) $display("hsiao (%0d,%0d): FAIL %s", CodeWidth, InfoWidth, what);
  endtask

  // Encode, then decode the code word {check, info} with the given positions flipped
  task automatic apply(info_t info, logic [CodeWidth-1:0] flips);
    enc_info = info;
    #1;
    {dec_check_in, dec_info_in} = {enc_check, info} ^ flips;
    #1;
  endtask

  task automatic check_matrix();
    for (int unsigned first = 0; first < CodeWidth; first++) begin
      if ($countones(code_column(first)) % 2 != 1) report($sformatf("column %0d even", first));
      for (int unsigned second = first + 1; second < CodeWidth; second++) begin
        if (code_column(first) == code_column(second)) begin
          report($sformatf("columns %0d and %0d equal", first, second));
        end
      end
    end
    $display("hsiao (%0d,%0d): matrix columns odd and distinct", CodeWidth, InfoWidth);
  endtask

  task automatic check_clean();
    info_t info;
    for (int unsigned trial = 0; trial < RandomWords * 10; trial++) begin
      info = (trial == 0) ? '0 : (trial == 1) ? '1 : random_info();
      apply(info, '0);
      if (enc_check !== reference_check(info)) report($sformatf("encode of %h", info));
      if (dec_class != ECC_CLEAN || dec_syndrome != '0 || dec_info_out !== info
          || dec_check_out !== enc_check) begin
        report($sformatf("clean decode of %h", info));
      end
    end
    $display("hsiao (%0d,%0d): %0d clean words encoded and decoded", CodeWidth, InfoWidth,
             RandomWords * 10);
  endtask

  task automatic check_single();
    info_t  info;
    check_t check;
    for (int unsigned trial = 0; trial < RandomWords; trial++) begin
      info  = (trial == 0) ? '0 : random_info();
      check = reference_check(info);
      for (int unsigned position = 0; position < CodeWidth; position++) begin
        apply(info, flip_mask(position));
        if (dec_class != ECC_CORRECTED || dec_syndrome != code_column(
                position
            ) || dec_info_out !== info || dec_check_out !== check) begin
          report($sformatf("single error at %0d in %h: class %s", position, info, dec_class.name()
                 ));
        end
      end
    end
    $display("hsiao (%0d,%0d): single errors checked at every position of %0d words", CodeWidth,
             InfoWidth, RandomWords);
  endtask

  task automatic check_double();
    info_t       info;
    int unsigned first;
    int unsigned second;

    // Sweep every pair on a few words
    for (int unsigned trial = 0; trial < 4; trial++) begin
      info = random_info();
      for (first = 0; first < CodeWidth; first++) begin
        for (second = first + 1; second < CodeWidth; second++) begin
          apply(info, flip_mask(first) | flip_mask(second));
          if (dec_class != ECC_DOUBLE || dec_syndrome != (code_column(
                  first
              ) ^ code_column(
                  second
              ))) begin
            report($sformatf("double error at %0d,%0d in %h", first, second, info));
          end
        end
      end
    end

    // Draw random pairs on random words
    for (int unsigned trial = 0; trial < RandomPairs; trial++) begin
      info   = random_info();
      first  = $urandom_range(CodeWidth - 1);
      second = $urandom_range(CodeWidth - 2);
      if (second >= first) second++;
      apply(info, flip_mask(first) | flip_mask(second));
      if (dec_class != ECC_DOUBLE) begin
        report($sformatf("double error at %0d,%0d in %h", first, second, info));
      end
    end
    $display("hsiao (%0d,%0d): %0d double errors checked", CodeWidth, InfoWidth,
             4 * CodeWidth * (CodeWidth - 1) / 2 + RandomPairs);
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed + InfoWidth));
    errors_o = 0;
    #1;
    check_matrix();
    check_clean();
    check_single();
    check_double();
    done = 1'b1;
  end

  assign done_o = done;

endmodule
