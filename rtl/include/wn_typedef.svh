// ============================================================================
// wn_typedef.svh : flit, AXI4 and APB struct macros
// ============================================================================

`ifndef WN_TYPEDEF_SVH
`define WN_TYPEDEF_SVH

// ----------------------------------------------------------------------------
// Flit on a link, with its VC and framing bits
// ----------------------------------------------------------------------------

`define WN_TYPEDEF_FLIT(flit_t, FW)                  \
  typedef struct packed {                            \
    logic                         valid;             \
    logic                         head;              \
    logic                         tail;              \
    logic [wn_pkg::WnVcBits-1:0]  vc;                \
    logic [(FW)/8-1:0]            be;                \
    logic [(FW)-1:0]              data;              \
  } flit_t;

// ----------------------------------------------------------------------------
// AXI4 channels and bundles
// ----------------------------------------------------------------------------

`define WN_TYPEDEF_AXI(prefix, ADDR_W, ID_W, DATA_W) \
  typedef struct packed {                            \
    logic [(ID_W)-1:0]   id;                         \
    logic [(ADDR_W)-1:0] addr;                       \
    logic [7:0]          len;                        \
    logic [2:0]          size;                       \
    logic [1:0]          burst;                      \
    logic                lock;                       \
    logic [3:0]          cache;                      \
    logic [2:0]          prot;                       \
    logic [3:0]          qos;                        \
  } prefix``_ax_t;                                   \
  typedef struct packed {                            \
    logic [(DATA_W)-1:0]   data;                     \
    logic [(DATA_W)/8-1:0] strb;                     \
    logic                  last;                     \
  } prefix``_w_t;                                    \
  typedef struct packed {                            \
    logic [(ID_W)-1:0] id;                           \
    logic [1:0]        resp;                         \
  } prefix``_b_t;                                    \
  typedef struct packed {                            \
    logic [(ID_W)-1:0]   id;                         \
    logic [(DATA_W)-1:0] data;                       \
    logic [1:0]          resp;                       \
    logic                last;                       \
  } prefix``_r_t;                                    \
  typedef struct packed {                            \
    prefix``_ax_t aw;                                \
    logic         aw_valid;                          \
    prefix``_w_t  w;                                 \
    logic         w_valid;                           \
    logic         b_ready;                           \
    prefix``_ax_t ar;                                \
    logic         ar_valid;                          \
    logic         r_ready;                           \
  } prefix``_req_t;                                  \
  typedef struct packed {                            \
    logic         aw_ready;                          \
    logic         w_ready;                           \
    logic         b_valid;                           \
    prefix``_b_t  b;                                 \
    logic         ar_ready;                          \
    logic         r_valid;                           \
    prefix``_r_t  r;                                 \
  } prefix``_resp_t;

// ----------------------------------------------------------------------------
// APB4 completer bundle
// ----------------------------------------------------------------------------

`define WN_TYPEDEF_APB(prefix)                       \
  typedef struct packed {                            \
    logic [wn_pkg::WnApbAddrBits-1:0] paddr;         \
    logic                             psel;          \
    logic                             penable;       \
    logic                             pwrite;        \
    logic [31:0]                      pwdata;        \
    logic [3:0]                       pstrb;         \
    logic [2:0]                       pprot;         \
  } prefix``_req_t;                                  \
  typedef struct packed {                            \
    logic        pready;                             \
    logic [31:0] prdata;                             \
    logic        pslverr;                            \
  } prefix``_resp_t;

// ----------------------------------------------------------------------------
// Every type of one Waratah-NoC instance, from its configuration
// ----------------------------------------------------------------------------

`define WN_TYPEDEF_ALL(Cfg)                                                   \
  `WN_TYPEDEF_FLIT(flit_t, Cfg.flit_width)                                  \
  `WN_TYPEDEF_AXI(ini, Cfg.axi_addr_width, Cfg.axi_id_width,              \
                  Cfg.axi_data_width)                                       \
  `WN_TYPEDEF_AXI(targ, Cfg.local_addr_width, wn_pkg::WnTargIdBits,         \
                  Cfg.axi_data_width)                                       \
  `WN_TYPEDEF_APB(apb)

`endif
