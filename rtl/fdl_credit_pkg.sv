// Types shared by the transmit queues and the credit manager
package fdl_credit_pkg;

  import fdl_pkg::*;

  // Counter index inside one credit type, equal to cu_sel[3:1]
  parameter int unsigned NUM_CREDIT_IDX = 5;
  parameter int unsigned CREDIT_IDX_W = 3;
  parameter logic [CREDIT_IDX_W-1:0] CREDIT_IDX_SHARED = 3'd4;

  // Credit types, equal to cu_sel[0]
  parameter int unsigned NUM_CREDIT_TYPES = 2;
  parameter int unsigned CREDIT_TYPE_HDR = 0;
  parameter int unsigned CREDIT_TYPE_DATA = 1;

  // Largest credit need of one TLP per class
  parameter int unsigned P_MAX_LINES = MAX_TLP_LINES;
  parameter int unsigned NP_MAX_LINES = 1;

  // Reclaim exchange in the credit update field.
  //
  //   cu_sel 10, 11  request, header or data counter (cu_sel[0] is the type)
  //                  cu_value[11:9] counter index (0 P VC0, 1 NP VC0, 2 P VC1,
  //                  3 NP VC1, 4 shared), cu_value[8] exchange id,
  //                  cu_value[7:0] unused credits the transmitter may keep
  //   cu_sel 12, 13  confirmation with id 0, header or data counter
  //   cu_sel 14, 15  confirmation with id 1, header or data counter
  //                  cu_value[11:9] counter index, cu_value[8:0] low nine bits
  //                  of the transmitter's new limit
  //
  // The receiver repeats the request and sends no limit for that counter until
  // a confirmation with the same id comes back, then takes the confirmed limit
  // as its own and toggles the id. The transmitter stops picks of the class,
  // lets the debits in flight land, lowers its limit at a flit boundary to
  // consumed plus at most the kept amount, and confirms. A repeated request
  // gives up nothing more, and a request arriving while one is in progress is
  // dropped and comes again, so lost or repeated messages are harmless.
  parameter logic [3:0] CU_RECLAIM_REQ = 4'd10;
  parameter logic [3:0] CU_RECLAIM_CONF = 4'd12;
  parameter int unsigned RECLAIM_KEEP_W = 8;
  parameter int unsigned RECLAIM_LIMIT_W = 9;

  // Registered per class and VC, high when a pick may be made this cycle
  typedef struct packed {
    logic [NUM_VCS-1:0] p_ok;
    logic [NUM_VCS-1:0] np_ok;
    logic               cpl_ok;
  } tx_credit_ok_t;

  // Picks made one cycle earlier, with the data lines of each
  typedef struct packed {
    logic       p_valid;
    logic       p_vc;
    logic [2:0] p_lines;
    logic       np_valid;
    logic       np_vc;
    logic [2:0] np_lines;
  } tx_debit_t;

  // Pool chosen for each debit, two cycles after the debit
  typedef struct packed {
    logic p_shared;
    logic np_shared;
  } tx_debit_pool_t;

  // Partition used when the block leaves reset. Each class keeps a small dedicated share
  // and may borrow the whole shared pool, so one class streaming alone has credit for the
  // credit loop at the link rate (see the architecture's credit section).
  parameter credit_partition_t CREDIT_PARTITION_DEFAULT = '{
      sh_hdr: 9'd192,
      sh_data: 9'd192,
      ded_hdr_p0: 9'd48,
      ded_data_p0: 9'd24,
      ded_hdr_np0: 9'd48,
      ded_data_np0: 9'd8,
      ded_hdr_p1: 9'd48,
      ded_data_p1: 9'd24,
      ded_hdr_np1: 9'd48,
      ded_data_np1: 9'd8,
      cap_hdr: 9'd192,
      cap_data: 9'd192
  };

  // Allotment of one counter in a partition
  // The borrow caps are not allotments, so part of the argument is unused
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [8:0] partition_allot(credit_partition_t part, logic ctype,
                                                 logic [CREDIT_IDX_W-1:0] idx);
    logic [8:0] hdr [NUM_CREDIT_IDX];
    logic [8:0] data[NUM_CREDIT_IDX];
    hdr = '{part.ded_hdr_p0, part.ded_hdr_np0, part.ded_hdr_p1, part.ded_hdr_np1, part.sh_hdr};
    data = '{
        part.ded_data_p0,
        part.ded_data_np0,
        part.ded_data_p1,
        part.ded_data_np1,
        part.sh_data
    };
    return (ctype == CREDIT_TYPE_HDR[0]) ? hdr[idx] : data[idx];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
