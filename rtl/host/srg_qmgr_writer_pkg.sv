// Entries and burst commands of the queue manager's result and completion writer.
package srg_qmgr_writer_pkg;
  import srg_pkg::*;

  localparam int unsigned WRITER_ENTRIES = 4;
  localparam int unsigned WRITER_ENTRY_W = 2;

  typedef logic [WRITER_ENTRY_W-1:0] writer_idx_t;

  // one burst: a completion record, or up to a page of a result from an output slot
  typedef struct packed {
    logic        cpl;
    writer_idx_t idx;
    part_id_t    part;
    axi_addr_t   addr;
    logic [7:0]  len;
    logic [6:0]  slot_word;
    core_id_t    core;
    logic        slot;
  } writer_cmd_t;

endpackage
