// Translation cache types
package fdl_atc_pkg;

  import fdl_pkg::*;

  // Only the cache's own modules read these, so a build without the cache sees them unused
  /* verilator lint_off UNUSEDPARAM */

  // Sizes
  parameter int unsigned SET_W = $clog2(ATC_SETS);
  parameter int unsigned WAY_W = $clog2(ATC_WAYS);
  parameter int unsigned NUM_SLOTS = NUM_ATS_TAGS;
  parameter int unsigned SLOT_W = $clog2(NUM_SLOTS);

  // Half the slots, so one function missing against a slow host leaves 16 to the others
  parameter int unsigned FUNCTION_SLOT_CAP = NUM_SLOTS / 2;

  // Requests in the transmit queues. The queues take at most 32 of the cache's port
  // (MISC_NP_CAP of the transmit queues), and the last 8 go to functions that have none there.
  parameter int unsigned QUEUED_REQUEST_CAP = 32;
  parameter int unsigned QUEUED_REQUEST_LIMIT = 24;
  parameter int unsigned QUEUED_W = 6;

  parameter int unsigned NUM_PORTS = 2;
  parameter int unsigned NUM_WAITERS = NUM_PORTS << ATC_ID_W;
  parameter int unsigned WAITER_W = $clog2(NUM_WAITERS);
  parameter int unsigned NUM_EPOCHS = 1 << EPOCH_W;
  parameter int unsigned EPOCH_COUNT_W = 11;
  parameter int unsigned INV_PTR_W = $clog2(INV_QUEUE_DEPTH);
  parameter int unsigned ATC_ERR_SOURCES = 3;

  // Page sizes are kept as log2 minus 12, so 0 to 18 for 4 KB to 1 GB
  parameter int unsigned SIZE_W = 5;
  parameter int unsigned MIN_PAGE_LOG2 = 12;
  parameter int unsigned MAX_PAGE_LOG2 = 30;

  // 2^(10+15) cycles is the longest timeout
  parameter int unsigned TIMER_W = 26;

  /* verilator lint_on UNUSEDPARAM */

  // One entry of the tag store
  typedef struct packed {
    logic              valid;
    logic [FUNC_W-1:0] func;
    logic [PAGE_W-1:0] page;
    logic [SIZE_W-1:0] size;
  } atc_tag_t;

  // One entry of the data RAM
  typedef struct packed {
    logic [PAGE_W-1:0] page;
    logic              write_ok;
    logic              read_ok;
  } atc_data_t;

  typedef enum logic [1:0] {
    ITEM_LOOKUP,
    ITEM_FAIL,
    ITEM_FILL,
    ITEM_RESOLVE
  } atc_item_e;

  // How a request slot ended
  typedef enum logic [1:0] {
    OUTCOME_OK,
    OUTCOME_FAIL,
    OUTCOME_TIMEOUT,
    OUTCOME_DISCARD
  } atc_outcome_e;

  typedef enum logic [1:0] {
    SLOT_FREE,
    SLOT_PENDING,
    SLOT_ANSWERED,
    SLOT_ORPHAN
  } atc_slot_state_e;

  typedef enum logic [2:0] {
    WAITER_IDLE,
    WAITER_WAIT,
    WAITER_NOSLOT,
    WAITER_RETRY,
    WAITER_FAIL,
    WAITER_FLIGHT,
    WAITER_DISABLED
  } atc_waiter_state_e;

  // One operation in the lookup pipeline
  typedef struct packed {
    atc_item_e           kind;
    logic                from_waiter;
    logic                disabled;
    logic                port;
    logic [ATC_ID_W-1:0] id;
    logic [FUNC_W-1:0]   func;
    logic [PAGE_W-1:0]   page;
    logic                write;
    logic [SLOT_W-1:0]   slot;
    atc_outcome_e        outcome;
    logic [SIZE_W-1:0]   size;
    logic [SET_W-1:0]    set;
    logic [EPOCH_W-1:0]  epoch;
  } atc_item_t;

  // A queued invalidation
  typedef struct packed {
    logic              discard;
    logic [TAG_W-1:0]  tag;
    logic [FUNC_W-1:0] func;
    logic [5:0]        size_log2;
    logic [PAGE_W-1:0] page;
  } atc_inv_t;

  // Set of a 4 KB page, mixing the low page bits with the function
  function automatic logic [SET_W-1:0] atc_set(logic [FUNC_W-1:0] func,
                                               logic [2*SET_W-1:0] low_page);
    return low_page[SET_W-1:0] ^ low_page[2*SET_W-1:SET_W] ^ func;
  endfunction

  // Page bits that a page of the given size keeps in its tag
  function automatic logic [PAGE_W-1:0] atc_keep_mask(logic [SIZE_W-1:0] size);
    logic [PAGE_W-1:0] mask;
    for (int unsigned bit_index = 0; bit_index < PAGE_W; bit_index++) begin
      mask[bit_index] = (bit_index >= int'(size));
    end
    return mask;
  endfunction

  // Page bits that an invalidation range keeps, from log2 of its size in bytes
  function automatic logic [PAGE_W-1:0] atc_range_mask(logic [5:0] size_log2);
    logic [PAGE_W-1:0] mask;
    for (int unsigned bit_index = 0; bit_index < PAGE_W; bit_index++) begin
      mask[bit_index] = (bit_index + MIN_PAGE_LOG2 >= int'(size_log2));
    end
    return mask;
  endfunction

endpackage
