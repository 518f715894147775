// Error log, containment and interrupt registers of one instance

class fdl_tb_err_model;
  // Status words, and the bits whose value the specification leaves open
  logic [31:0] status[NUM_FUNCTIONS];
  logic [31:0] maybe[NUM_FUNCTIONS];
  logic [31:0] global_status;
  logic [31:0] global_maybe;

  // First-error log. known is clear when an event that may or may not happen
  // could have filled it.
  bit first_valid;
  bit first_known;
  bit first_func_known;
  bit first_uncorrectable;
  int first_code;
  int first_func;
  tlp_hdr_t first_hdr;
  bit first_hdr_known;

  bit contain_en[NUM_FUNCTIONS];
  bit contained[NUM_FUNCTIONS];
  logic [2:0] irq_status;
  logic [2:0] irq_maybe;
  logic [2:0] irq_enable;

  localparam int IRQ_ERROR = 0;
  localparam int IRQ_CONTAIN = 1;
  localparam int IRQ_FIRST = 2;

  function new();
    foreach (status[f]) begin
      status[f] = '0;
      maybe[f] = '0;
      contain_en[f] = 0;
      contained[f] = 0;
    end
    global_status = '0;
    global_maybe = '0;
    first_valid = 0;
    first_known = 1;
    irq_status = '0;
    irq_maybe = '0;
    irq_enable = '0;
  endfunction

  // The Uncorrectable column of the error code table
  static function bit uncorrectable(err_code_e code);
    return code inside {ERR_MALFORMED, ERR_CPL_STATUS, ERR_POISONED, ERR_CPL_TIMEOUT,
                        ERR_TRANS_FAULT, ERR_AXI_MGR_RESP};
  endfunction

  // func is -1 for an event without a known function
  function void log_event(int func, err_code_e code, tlp_hdr_t hdr, bit hdr_known);
    if (func >= 0) begin
      status[func][int'(code)] = 1'b1;
      maybe[func][int'(code)]  = 1'b0;
    end else begin
      global_status[int'(code)] = 1'b1;
      global_maybe[int'(code)]  = 1'b0;
    end
    irq_status[IRQ_ERROR] = 1'b1;
    if (!first_valid) begin
      first_valid = 1;
      first_func_known = func >= 0;
      first_uncorrectable = uncorrectable(code);
      first_code = int'(code);
      first_func = (func >= 0) ? func : 0;
      first_hdr = hdr;
      first_hdr_known = hdr_known;
      irq_status[IRQ_FIRST] = 1'b1;
    end
    if (func >= 0 && uncorrectable(code) && contain_en[func] && !contained[func]) begin
      contained[func] = 1;
      irq_status[IRQ_CONTAIN] = 1'b1;
    end
  endfunction

  // An event that the specification allows but does not require
  function void allow_event(int func, err_code_e code);
    if (func >= 0 && uncorrectable(code) && contain_en[func])
      tb_error($sformatf(
               "test allows an optional event %0d that could contain function %0d", code, func));
    if (func >= 0 && !status[func][int'(code)]) maybe[func][int'(code)] = 1'b1;
    if (func < 0 && !global_status[int'(code)]) global_maybe[int'(code)] = 1'b1;
    if (!irq_status[IRQ_ERROR]) irq_maybe[IRQ_ERROR] = 1'b1;
    if (!first_valid) begin
      first_known = 0;
      irq_maybe[IRQ_FIRST] = 1'b1;
    end
  endfunction

  function void clear_status(int func, logic [31:0] mask);
    status[func] &= ~mask;
    maybe[func] &= ~mask;
  endfunction

  function void clear_first();
    first_valid = 0;
    first_known = 1;
  endfunction

  function void clear_irq(logic [2:0] mask);
    irq_status &= ~mask;
    irq_maybe &= ~mask;
  endfunction

  // A function reset ends its containment. The register map does not say
  // whether it clears the status word, so that word is open afterwards.
  function void func_reset(int func);
    contained[func] = 0;
    maybe[func] |= status[func];
    status[func] = '0;
  endfunction

  function logic [31:0] contain_word(int word, bit en);
    logic [31:0] value;
    for (int b = 0; b < 32; b++) value[b] = en ? contain_en[32*word+b] : contained[32*word+b];
    return value;
  endfunction

  // Pending bit: 1 must be seen, 0 must be seen, or either
  function int pending(int func);
    if ((status[func] & ~maybe[func]) != 0) return 1;
    if ((status[func] | maybe[func]) == 0) return 0;
    return -1;
  endfunction

  function int irq_line();
    if ((irq_status & irq_enable) != 0) return 1;
    if (((irq_status | irq_maybe) & irq_enable) == 0) return 0;
    return -1;
  endfunction

  function logic [31:0] first_info();
    if (!first_valid) return '0;
    return {
      18'd0, 6'(first_func), 4'(first_code), 1'b0, first_uncorrectable, first_func_known, 1'b1
    };
  endfunction
endclass
