// ============================================================================
// vfw_conn_pkg.sv : connection table insert types
// ============================================================================

package vfw_conn_pkg;

  import vfw_pkg::*;

  // ==========================================================================
  // Insert request and response
  // ==========================================================================

  typedef enum logic [1:0] {
    INSERT_WRITTEN = 2'd0,
    INSERT_FULL    = 2'd1,
    INSERT_EVICT   = 2'd2
  } vfw_insert_result_e;

  // Both buckets lie in opposite halves of the banks, so the two reads issue
  // in one cycle. The bank and row fields name the preferred bucket.
  typedef struct packed {
    logic [BankBits-1:0]      bank;
    logic [BucketRowBits-1:0] row;
    logic [BankBits-1:0]      other_bank;
    logic [BucketRowBits-1:0] other_row;
    logic                     pair;
    logic [1:0][SlotBits-1:0] data;
    logic [BankTagBits-1:0]   tag;
  } vfw_insert_req_t;

  // Both buckets of an insert, as it gave them
  typedef struct packed {
    logic [BankBits-1:0]      bank;
    logic [BucketRowBits-1:0] row;
    logic [BankBits-1:0]      other_bank;
    logic [BucketRowBits-1:0] other_row;
    logic                     pair;
  } vfw_insert_places_t;

  // Ring slots that hold the data of open inserts
  localparam int unsigned InsertSlotBits = 3;

  // After a write, bank, row, way and pair name the slot taken. After an
  // eviction they name the ways to free, and ways holds that bucket as read.
  // When both buckets are full, ways holds the preferred bucket.
  //
  // An insert that evicts is answered twice. Its place in the answer order
  // gets result evict, and its outcome follows with late set, after the
  // answers of later inserts.
  typedef struct packed {
    vfw_insert_result_e            result;
    logic [BankBits-1:0]           bank;
    logic [BucketRowBits-1:0]      row;
    logic [WayBits-1:0]            way;
    logic                          pair;
    logic [Ways-1:0][SlotBits-1:0] ways;
    logic [BankTagBits-1:0]        tag;
    logic                          late;
  } vfw_insert_rsp_t;

endpackage
