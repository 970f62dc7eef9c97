// Record fields that the key store's units pass between them.
package srg_keystore_pkg;
  import srg_pkg::*;

  typedef logic [KEY_LEN_W-1:0] key_length_t;  // slots of a record, header included
  typedef logic [KEY_USE_W-1:0] key_use_count_t;  // counted users of a record

endpackage
