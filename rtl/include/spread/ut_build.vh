// ============================================================================
// ut_build.vh : spread build counts
// ============================================================================

localparam UT_SPREAD         = 1;
localparam UT_FEEDS          = 2;
localparam UT_FEED_PORTS     = 4;
localparam UT_ORDER_PORTS    = 4;
localparam UT_PORTS          = 8;
localparam UT_STRATS         = 16;
localparam UT_SESSIONS       = 16;
localparam UT_INSTRS         = 16384;
localparam UT_WAYS           = 8;
localparam UT_SLOT_ROWS      = 512;
localparam UT_RISK_SLOTS     = 1024;
localparam UT_TEMPLATES      = 128;
localparam UT_TEMPLATE_BYTES = 128;
localparam UT_EBUF_BYTES     = 8192;
