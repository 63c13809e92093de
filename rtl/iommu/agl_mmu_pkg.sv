// ============================================================================
// agl_mmu_pkg.sv : IOMMU widths, table formats and unit records
// ============================================================================

package agl_mmu_pkg;

  // ==========================================================================
  // Widths
  // ==========================================================================

  localparam int unsigned IOVA_WIDTH        = 64;
  localparam int unsigned PA_WIDTH          = 48;
  localparam int unsigned PAGE_OFFSET_WIDTH = 12;
  localparam int unsigned PPN_WIDTH         = PA_WIDTH - PAGE_OFFSET_WIDTH;
  localparam int unsigned VPN_WIDTH         = PA_WIDTH - PAGE_OFFSET_WIDTH;
  localparam int unsigned ID_WIDTH          = 8;
  localparam int unsigned DEVICE_WIDTH      = 16;
  localparam int unsigned VMID_WIDTH        = 16;
  localparam int unsigned DATA_WIDTH        = 512;
  localparam int unsigned STRB_WIDTH        = DATA_WIDTH / 8;
  localparam int unsigned WALK_ID_WIDTH     = 4;
  localparam int unsigned MAX_WALKS         = 1 << WALK_ID_WIDTH;
  localparam int unsigned LIMIT_WIDTH       = DEVICE_WIDTH + 1;
  localparam int unsigned LEN_WIDTH         = 8;
  localparam int unsigned LEVEL_WIDTH       = 2;
  localparam int unsigned INDEX_BITS        = 9;
  localparam int unsigned CONTEXT_BYTES     = 64;
  localparam int unsigned PTE_BYTES         = 8;

  // Input widths of the two table modes
  localparam int unsigned INPUT_WIDTH_3LEVEL = 39;
  localparam int unsigned INPUT_WIDTH_4LEVEL = 48;

  // ==========================================================================
  // Scalar types
  // ==========================================================================

  typedef logic [IOVA_WIDTH-1:0]   iova_t;
  typedef logic [PA_WIDTH-1:0]     pa_t;
  typedef logic [PPN_WIDTH-1:0]    ppn_t;
  typedef logic [VPN_WIDTH-1:0]    vpn_t;
  typedef logic [ID_WIDTH-1:0]     axi_id_t;
  typedef logic [DEVICE_WIDTH-1:0] device_t;
  typedef logic [VMID_WIDTH-1:0]   vmid_t;
  typedef logic [LEN_WIDTH-1:0]    axi_len_t;
  typedef logic [LEVEL_WIDTH-1:0]  level_t;
  typedef logic [DATA_WIDTH-1:0]   line_data_t;
  typedef logic [STRB_WIDTH-1:0]   line_strb_t;
  typedef logic [LIMIT_WIDTH-1:0]  dct_limit_t;

  // ==========================================================================
  // Encodings
  // ==========================================================================

  typedef enum logic [1:0] {
    MODE_OFF      = 2'd0,
    MODE_3LEVEL   = 2'd1,
    MODE_4LEVEL   = 2'd2,
    MODE_RESERVED = 2'd3
  } stage_mode_e;

  typedef enum logic [1:0] {
    PAGE_4K = 2'd0,
    PAGE_2M = 2'd1,
    PAGE_1G = 2'd2
  } page_size_e;

  typedef enum logic [3:0] {
    CAUSE_NONE         = 4'd0,
    CAUSE_DEVICE_RANGE = 4'd1,
    CAUSE_CONTEXT      = 4'd2,
    CAUSE_WALK_ERROR   = 4'd3,
    CAUSE_TRANSLATION  = 4'd4,
    CAUSE_PERMISSION   = 4'd5,
    CAUSE_ACCESS       = 4'd6,
    CAUSE_ADDRESS_SIZE = 4'd7,
    CAUSE_CROSS_4K     = 4'd8,
    CAUSE_DISABLED     = 4'd9
  } fault_cause_e;

  typedef enum logic [1:0] {
    STAGE_NONE = 2'd0,
    STAGE_1    = 2'd1,
    STAGE_2    = 2'd2
  } fault_stage_e;

  typedef enum logic [2:0] {
    INV_NONE        = 3'd0,
    INV_ALL         = 3'd1,
    INV_VMID        = 3'd2,
    INV_DEVICE      = 3'd3,
    INV_DEVICE_IOVA = 3'd4,
    INV_VMID_IPA    = 3'd5,
    INV_SYNC        = 3'd6
  } inv_kind_e;

  // AXI response codes
  localparam logic [1:0] RESP_OKAY   = 2'b00;
  localparam logic [1:0] RESP_EXOKAY = 2'b01;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  // Fixed walk-port read attributes
  localparam logic [2:0] WALK_ARSIZE  = 3'd6;
  localparam logic [1:0] WALK_ARBURST = 2'b01;
  localparam logic [3:0] WALK_ARCACHE = 4'b0010;
  localparam logic [2:0] WALK_ARPROT  = 3'b001;

  // ==========================================================================
  // Table formats
  // ==========================================================================

  // Page table entry, both stages
  typedef struct packed {
    logic [15:0]          reserved_high;
    ppn_t                 ppn;
    logic [5:0]           reserved_low;
    logic                 d;
    logic                 a;
    logic                 u;
    logic                 w;
    logic                 r;
    logic                 v;
  } pte_t;

  // Device context, words 0 to 2 (words 3 to 7 are reserved)
  typedef struct packed {
    logic [15:0]          s2_root_reserved_high;
    ppn_t                 s2_root;
    logic [11:0]          s2_root_reserved_low;
    logic [15:0]          s1_root_reserved_high;
    ppn_t                 s1_root;
    logic [11:0]          s1_root_reserved_low;
    logic [31:0]          word0_reserved_high;
    vmid_t                vmid;
    logic [9:0]           word0_reserved_low;
    logic                 fsup;
    stage_mode_e          s2_mode;
    stage_mode_e          s1_mode;
    logic                 v;
  } context_raw_t;

  // Context as held by the context cache, checked and decoded
  typedef struct packed {
    stage_mode_e          s1_mode;
    stage_mode_e          s2_mode;
    logic                 fsup;
    vmid_t                vmid;
    ppn_t                 s1_root;
    ppn_t                 s2_root;
  } context_t;

  // ==========================================================================
  // Transactions
  // ==========================================================================

  // Access kind, which decides permission checks
  typedef struct packed {
    logic                 write;
    logic                 priv;
  } access_kind_t;

  typedef struct packed {
    logic                 r;
    logic                 w;
    logic                 u;
  } perm_t;

  // Upstream address channel, AW or AR
  typedef struct packed {
    axi_id_t              id;
    iova_t                addr;
    axi_len_t             len;
    logic [2:0]           size;
    logic [1:0]           burst;
    logic                 lock;
    logic [3:0]           cache;
    logic [2:0]           prot;
    logic [3:0]           qos;
    logic [3:0]           region;
    device_t              device;
    logic                 relaxed;
  } up_addr_t;

  // Downstream address channel, AW or AR
  typedef struct packed {
    axi_id_t              id;
    pa_t                  addr;
    axi_len_t             len;
    logic [2:0]           size;
    logic [1:0]           burst;
    logic                 lock;
    logic [3:0]           cache;
    logic [2:0]           prot;
    logic [3:0]           qos;
    logic [3:0]           region;
    logic                 relaxed;
  } dn_addr_t;

  // ==========================================================================
  // IOTLB
  // ==========================================================================

  typedef struct packed {
    device_t              device;
    vpn_t                 vpn;
  } tlb_lookup_t;

  // Valid in the cycle after its lookup
  typedef struct packed {
    logic                 hit;
    page_size_e           size;
    ppn_t                 ppn;
    perm_t                perm;
  } tlb_result_t;

  typedef struct packed {
    logic                 epoch;
    device_t              device;
    vmid_t                vmid;
    vpn_t                 vpn;
    page_size_e           size;
    ppn_t                 ppn;
    perm_t                perm;
  } tlb_fill_t;

  // ==========================================================================
  // Walks
  // ==========================================================================

  // A request that may join a live walk unless no_join is set
  typedef struct packed {
    device_t              device;
    iova_t                iova;
    access_kind_t         kind;
    logic                 no_join;
  } walk_req_t;

  typedef struct packed {
    fault_cause_e         cause;
    fault_stage_e         stage;
    level_t               level;
    pa_t                  ipa;
    logic                 ipa_final;
  } walk_fault_t;

  // Broadcast to both queues when a walk ends
  typedef struct packed {
    logic [WALK_ID_WIDTH-1:0] slot;
    access_kind_t         kind;
    logic                 ok;
    page_size_e           size;
    ppn_t                 ppn;
    perm_t                perm;
    walk_fault_t          fault;
    logic                 suppress;
  } walk_result_t;

  // ==========================================================================
  // Walk caches
  // ==========================================================================

  typedef enum logic [1:0] {
    WC_CONTEXT = 2'd0,
    WC_STAGE1  = 2'd1,
    WC_STAGE2  = 2'd2
  } wcache_kind_e;

  // Stage-1 lookups use device and iova, stage-2 lookups vmid and iova as IPA
  typedef struct packed {
    wcache_kind_e         kind;
    device_t              device;
    vmid_t                vmid;
    vpn_t                 vpn;
  } wcache_lookup_t;

  // Valid in the cycle after its lookup
  typedef struct packed {
    logic                 hit;
    context_t             ctx;
    level_t               s1_level;
    ppn_t                 s1_table;
    page_size_e           s2_size;
    ppn_t                 s2_ppn;
    perm_t                s2_perm;
  } wcache_result_t;

  // s1_level is the level of the next table that s1_table holds
  typedef struct packed {
    logic                 epoch;
    wcache_kind_e         kind;
    device_t              device;
    vmid_t                vmid;
    vpn_t                 vpn;
    context_t             ctx;
    level_t               s1_level;
    ppn_t                 s1_table;
    page_size_e           s2_size;
    ppn_t                 s2_ppn;
    perm_t                s2_perm;
  } wcache_fill_t;

  // ==========================================================================
  // Invalidation
  // ==========================================================================

  typedef struct packed {
    inv_kind_e            kind;
    device_t              device;
    vmid_t                vmid;
    iova_t                addr;
  } inv_cmd_t;

  // ==========================================================================
  // Faults, local responses and write routing
  // ==========================================================================

  typedef struct packed {
    fault_cause_e         cause;
    fault_stage_e         stage;
    level_t               level;
    logic                 write;
    logic                 priv;
    axi_id_t              id;
    device_t              device;
    iova_t                iova;
    pa_t                  ipa;
  } fault_rec_t;

  // Every push counts as a fault, and a suppressed one is not stored
  typedef struct packed {
    fault_rec_t           rec;
    logic                 suppress;
  } fault_push_t;

  typedef struct packed {
    axi_id_t              id;
    axi_len_t             len;
  } local_rsp_t;

  // One per AW in AW order, at the cycle the AW leaves its queue
  typedef struct packed {
    logic                 forward;
    axi_len_t             len;
  } wroute_t;

endpackage
