// Capability resolution reference

class tb_capref;
  // Local advertisement from register values and the training result
  static function capword_t local_word(bit [11:0] cap_en, bit dp, bit streaming, bit retry_ok);
    capword_t word;
    word = '0;
    word[11:0] = cap_en;
    word[`LK_CAP_RETRY] = cap_en[`LK_CAP_RETRY] & retry_ok;
    if (!word[`LK_CAP_RETRY]) begin
      word[`LK_CAP_FMT_STD] = 1'b0;
      word[`LK_CAP_FMT_LAT] = 1'b0;
      word[`LK_CAP_FMT_LATSPARE] = 1'b0;
      word[`LK_CAP_FMT_68B] = 1'b0;
    end
    word[`LK_CAP_DP] = dp;
    word[`LK_CAP_STREAMING] = streaming;
    word[`LK_CAP_MODULES] = 1'(MODULES - 1);
    return word;
  endfunction

  // Resolve two advertisements; the result does not depend on the order
  static function tb_link_cfg resolve(capword_t word_a, capword_t word_b);
    tb_link_cfg res;
    capword_t common;
    bit both_stacks;
    res = new();
    res.valid = 1'b1;
    common = word_a & word_b;
    both_stacks = common[`LK_CAP_STACK0] & common[`LK_CAP_STACK1];

    // Straps and module counts
    if (word_a[`LK_CAP_MODULES] != word_b[`LK_CAP_MODULES]) begin
      res.fail = 1'b1;
      return res;
    end
    if (word_a[`LK_CAP_STREAMING] != word_b[`LK_CAP_STREAMING]) begin
      res.fail = 1'b1;
      return res;
    end
    if (!word_a[`LK_CAP_STREAMING] && (word_a[`LK_CAP_DP] == word_b[`LK_CAP_DP])) begin
      res.fail = 1'b1;
      return res;
    end

    // Format
    if (common[`LK_CAP_FMT_RAW]) begin
      res.fmt = `LK_FMT_RAW;
      res.retry = 1'b0;
      res.mux = `LK_MUX_SINGLE;
      if (common[`LK_CAP_STACK0]) res.stack_en = 2'b01;
      else if (common[`LK_CAP_STACK1]) res.stack_en = 2'b10;
      else res.fail = 1'b1;
      return res;
    end
    if (common[`LK_CAP_FMT_LATSPARE]) res.fmt = `LK_FMT_LATSPARE;
    else if (common[`LK_CAP_FMT_LAT]) res.fmt = `LK_FMT_LAT;
    else if (common[`LK_CAP_FMT_STD]) res.fmt = `LK_FMT_STD;
    else if (common[`LK_CAP_FMT_68B]) res.fmt = `LK_FMT_68B;
    else begin
      res.fail = 1'b1;
      return res;
    end
    res.retry = common[`LK_CAP_RETRY];

    // Multiplexing
    if (common[`LK_CAP_MUX_DYNAMIC] && both_stacks) begin
      res.mux = `LK_MUX_DYNAMIC;
      res.stack_en = 2'b11;
    end else if (common[`LK_CAP_MUX_STATIC] && both_stacks) begin
      res.mux = `LK_MUX_STATIC;
      res.stack_en = 2'b11;
    end else begin
      res.mux = `LK_MUX_SINGLE;
      if (common[`LK_CAP_STACK0]) res.stack_en = 2'b01;
      else if (common[`LK_CAP_STACK1]) res.stack_en = 2'b10;
      else res.fail = 1'b1;
    end
    return res;
  endfunction

  // Result fields of a finalize word that this model predicts
  static function bit [9:0] fin_fields(tb_link_cfg res);
    bit [9:0] word;
    word = '0;
    case (res.fmt)
      `LK_FMT_RAW:      word[`LK_CAP_FMT_RAW] = 1'b1;
      `LK_FMT_STD:      word[`LK_CAP_FMT_STD] = 1'b1;
      `LK_FMT_LAT:      word[`LK_CAP_FMT_LAT] = 1'b1;
      `LK_FMT_LATSPARE: word[`LK_CAP_FMT_LATSPARE] = 1'b1;
      default:          word[`LK_CAP_FMT_68B] = 1'b1;
    endcase
    word[`LK_CAP_RETRY] = res.retry;
    word[`LK_CAP_MUX_STATIC] = (res.mux == `LK_MUX_STATIC);
    word[`LK_CAP_MUX_DYNAMIC] = (res.mux == `LK_MUX_DYNAMIC);
    word[`LK_CAP_STACK0] = res.stack_en[0];
    word[`LK_CAP_STACK1] = res.stack_en[1];
    return word;
  endfunction

  // RESULT register value seen by one side, partner word given
  static function bit [31:0] result_reg(tb_link_cfg res, capword_t partner_word);
    bit [31:0] value;
    value = '0;
    value[2:0] = res.fmt;
    value[3] = res.retry;
    value[5:4] = res.mux;
    value[7:6] = res.stack_en;
    value[9:8] = partner_word[`LK_CAP_LIMIT1:`LK_CAP_LIMIT0];
    value[10] = partner_word[`LK_CAP_RETIMER];
    value[19:11] = partner_word[`LK_CAP_CREDITS];
    value[31] = 1'b1;
    return value;
  endfunction
endclass
