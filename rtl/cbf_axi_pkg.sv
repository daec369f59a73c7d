// AXI4 channel payloads of the memory ports

package cbf_axi_pkg;
  import cbf_pkg::*;

  typedef logic [AXI_ID_W-1:0] axi_id_t;
  typedef logic [AXI_LEN_W-1:0] axi_len_t;
  typedef logic [AXI_STRB_W-1:0] axi_strb_t;
  typedef logic [1:0] axi_resp_t;

  // Write and read address
  typedef struct packed {
    axi_id_t    id;
    addr_t      addr;
    axi_len_t   len;
    logic [2:0] size;
    logic [1:0] burst;
    logic       lock;
    logic [3:0] cache;
    logic [2:0] prot;
    logic [3:0] qos;
  } axi_ax_t;

  typedef axi_ax_t axi_aw_t;
  typedef axi_ax_t axi_ar_t;

  // Write data
  typedef struct packed {
    beat_t     data;
    axi_strb_t strb;
    logic      last;
  } axi_w_t;

  // Write response
  typedef struct packed {
    axi_id_t   id;
    axi_resp_t resp;
  } axi_b_t;

  // Read data
  typedef struct packed {
    axi_id_t   id;
    beat_t     data;
    axi_resp_t resp;
    logic      last;
  } axi_r_t;

endpackage
