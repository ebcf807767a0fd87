// ============================================================================
// ut_build.vh : small elastic buffers for the arbiter proof
// ============================================================================

localparam UT_SPREAD         = 0;
localparam UT_FEEDS          = 1;
localparam UT_FEED_PORTS     = 2;
localparam UT_ORDER_PORTS    = 2;
localparam UT_PORTS          = 4;
localparam UT_STRATS         = 8;
localparam UT_SESSIONS       = 8;
localparam UT_INSTRS         = 16384;
localparam UT_WAYS           = 8;
localparam UT_SLOT_ROWS      = 512;
localparam UT_RISK_SLOTS     = 1024;
localparam UT_TEMPLATES      = 128;
localparam UT_TEMPLATE_BYTES = 128;
localparam UT_EBUF_BYTES     = 32;
