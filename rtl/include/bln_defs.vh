`ifndef BLN_DEFS_VH
`define BLN_DEFS_VH

// sizes
`define BLN_MTU                  4096
`define BLN_MTU_LOG2             12
`define BLN_MAX_MSG_BYTES        1048576
`define BLN_MSG_LEN_W            21
`define BLN_PKT_IDX_W            8
`define BLN_PKTS_PER_MSG         256
`define BLN_PAYLOAD_LEN_W        13
`define BLN_EP_ID_W              10
`define BLN_N_EP                 1024
`define BLN_SLOT_W               10
`define BLN_N_SLOTS              1024
`define BLN_GEN_W                6
`define BLN_MSN_W                32
`define BLN_INC_W                16
`define BLN_KEY_W                20
`define BLN_ARRIVAL_W            32
`define BLN_PRIO_W               3
`define BLN_PKT_HANDLE_W         16
`define BLN_TX_TAG_W             16
`define BLN_WINDOW_BITS          2048
`define BLN_WINDOW_LOG2          11
`define BLN_COOKIE_W             64
`define BLN_ADDR_W               64
`define BLN_TIME_W               16
`define BLN_ATTEMPT_W            8
`define BLN_DRAIN_TICKS          4
`define BLN_PKT_COUNT_W          9
`define BLN_SEND_GUARD_LOG2      5
`define BLN_POSTED_ENTRIES       7
`define BLN_POSTED_COUNT_W       3

// header word
`define BLN_HDR_W                512
`define BLN_HDR_VERSION          3:0
`define BLN_HDR_TYPE             7:4
`define BLN_HDR_PRIO             10:8
`define BLN_HDR_FLAG_RETRANSMIT  11
`define BLN_HDR_FLAG_PROBE       12
`define BLN_HDR_FLAG_RECEIVER    13
`define BLN_HDR_FLAG_URGENT      14
`define BLN_HDR_FLAGS_RSVD       15:15
`define BLN_HDR_SRC_ID           31:16
`define BLN_HDR_DST_ID           47:32
`define BLN_HDR_SRC_INC          63:48
`define BLN_HDR_DST_INC          79:64
`define BLN_HDR_MSN              111:80
`define BLN_HDR_HANDLE           127:112
`define BLN_HDR_HANDLE_SLOT      121:112
`define BLN_HDR_HANDLE_GEN       127:122
`define BLN_HDR_MSG_LEN          159:128
`define BLN_HDR_OFFSET           191:160
`define BLN_HDR_LENGTH           223:192
`define BLN_HDR_CODE             231:224
`define BLN_HDR_GRANT_PRIO       234:232
`define BLN_HDR_RSVD_LO          239:235
`define BLN_HDR_ATTEMPT          247:240
`define BLN_HDR_ECHO_INC         263:248
`define BLN_HDR_RSVD_HI          511:264

`define BLN_VERSION              4'd1

// packet types
`define BLN_TYPE_DATA            4'd1
`define BLN_TYPE_GRANT           4'd2
`define BLN_TYPE_RESEND          4'd3
`define BLN_TYPE_ACK             4'd4
`define BLN_TYPE_BUSY            4'd5

// ack codes
`define BLN_ACK_OK               8'd0
`define BLN_ACK_ABORTED          8'd1
`define BLN_ACK_UNKNOWN          8'd2

// busy codes
`define BLN_BUSY_NO_ROOM         8'd0
`define BLN_BUSY_WINDOW          8'd1
`define BLN_BUSY_WAITING         8'd2
`define BLN_BUSY_NOT_SENT        8'd3

// resend codes
`define BLN_RESEND_RANGE         8'd0
`define BLN_RESEND_UNSEEN        8'd1
`define BLN_RESEND_LOST          8'd2

// rx header tuser
`define BLN_RX_TUSER_W           32
`define BLN_RX_TUSER_HANDLE      15:0
`define BLN_RX_TUSER_PAYLOAD     28:16

// tx header tuser
`define BLN_TX_TUSER_W           17
`define BLN_TX_TUSER_TAG         15:0
`define BLN_TX_TUSER_HAS_PAYLOAD 16

// rx descriptor
`define BLN_RXD_W                128
`define BLN_RXD_KIND             3:0
`define BLN_RXD_STATUS           7:4
`define BLN_RXD_HANDLE           23:8
`define BLN_RXD_SRC_ID           33:24
`define BLN_RXD_SRC_INC          49:34
`define BLN_RXD_MSN              81:50
`define BLN_RXD_OFFSET           102:82
`define BLN_RXD_LENGTH           123:103
`define BLN_RXD_RSVD             127:124

`define BLN_RXD_STORE            4'd1
`define BLN_RXD_DROP             4'd2
`define BLN_RXD_END              4'd3
`define BLN_RXD_STORE_END        4'd4

// tx payload descriptor
`define BLN_TXD_W                128
`define BLN_TXD_ADDR             63:0
`define BLN_TXD_LENGTH           76:64
`define BLN_TXD_TAG              95:80
`define BLN_TXD_INC              111:96

// transmit scheduler to outbound table: packets of the outbound table that left the block
`define BLN_LEFT_W               5
`define BLN_LEFT_DATA_HDR        0
`define BLN_LEFT_DATA_DESC       1
`define BLN_LEFT_RETX_HDR        2
`define BLN_LEFT_RETX_DESC       3
`define BLN_LEFT_PROBE           4

// completion status, shared by rx end records and completion entries
`define BLN_ST_OK                4'd0
`define BLN_ST_TIMEOUT           4'd1
`define BLN_ST_PEER_ABORTED      4'd2
`define BLN_ST_PEER_RESET        4'd3
`define BLN_ST_NO_ROOM           4'd4
`define BLN_ST_BAD_COMMAND       4'd6

// command ring entry
`define BLN_CMD_W                256
`define BLN_CMD_ADDR             63:0
`define BLN_CMD_LENGTH           95:64
`define BLN_CMD_DST_ID           111:96
`define BLN_CMD_FLAGS            127:112
`define BLN_CMD_COOKIE           191:128

// completion ring entry
`define BLN_CPL_W                256
`define BLN_CPL_COOKIE           63:0
`define BLN_CPL_MSN              95:64
`define BLN_CPL_PEER_ID          111:96
`define BLN_CPL_MSG_LEN          159:128
`define BLN_CPL_KIND             167:160
`define BLN_CPL_STATUS           175:168
`define BLN_CPL_PEER_INC         191:176
`define BLN_CPL_PHASE            255

`define BLN_CPL_KIND_TX          8'd1
`define BLN_CPL_KIND_RX          8'd2

// control packet request, the transmit formatter fills version, source id and own incarnation
`define BLN_CREQ_W               216
`define BLN_CREQ_TYPE            3:0
`define BLN_CREQ_CODE            11:4
`define BLN_CREQ_PRIO            14:12
`define BLN_CREQ_GRANT_PRIO      17:15
`define BLN_CREQ_FLAG_PROBE      18
`define BLN_CREQ_FLAG_RECEIVER   19
`define BLN_CREQ_DST_ID          29:20
`define BLN_CREQ_DST_INC         45:30
`define BLN_CREQ_MSN             77:46
`define BLN_CREQ_HANDLE          93:78
`define BLN_CREQ_MSG_LEN         125:94
`define BLN_CREQ_OFFSET          157:126
`define BLN_CREQ_LENGTH          189:158
`define BLN_CREQ_ATTEMPT         197:190
`define BLN_CREQ_ECHO_INC        213:198
`define BLN_CREQ_FLAG_URGENT     214
`define BLN_CREQ_FLAG_IN_LINE    215

// classifier to inbound state operation
`define BLN_IOP_W                176
`define BLN_IOP_KIND             3:0
`define BLN_IOP_SLOT             13:4
`define BLN_IOP_LOC              25:14
`define BLN_IOP_SRC_ID           35:26
`define BLN_IOP_SRC_INC          51:36
`define BLN_IOP_MSN              83:52
`define BLN_IOP_HANDLE           99:84
`define BLN_IOP_MSG_LEN          120:100
`define BLN_IOP_OFFSET           141:121
`define BLN_IOP_PAYLOAD          154:142
`define BLN_IOP_PKT_HANDLE       170:155
`define BLN_IOP_RETRANSMIT       171
`define BLN_IOP_PRIO             174:172
`define BLN_IOP_PAST_ALLOWANCE   175

`define BLN_IOP_NEW              4'd1
`define BLN_IOP_DATA             4'd2
`define BLN_IOP_PROBE            4'd3
`define BLN_IOP_PEER_ABORT       4'd4
`define BLN_IOP_PEER_UNKNOWN     4'd5
`define BLN_IOP_NOT_SENT         4'd6
`define BLN_IOP_GRANT            4'd7
`define BLN_IOP_PROMOTE_READ     4'd8
`define BLN_IOP_TIMER            4'd9
`define BLN_IOP_SCAN             4'd10

// lookup location of an inbound entry
`define BLN_LOC_W                12
`define BLN_LOC_INDEX            8:0
`define BLN_LOC_WAY              9
`define BLN_LOC_BANK             10
`define BLN_LOC_CAM              11

// inbound slot release to the classifier
`define BLN_REL_W                54
`define BLN_REL_SLOT             9:0
`define BLN_REL_LOC              21:10
`define BLN_REL_MSN              53:22

// classifier to outbound table control from peers
`define BLN_PCTL_W               161
`define BLN_PCTL_TYPE            3:0
`define BLN_PCTL_CODE            11:4
`define BLN_PCTL_GRANT_PRIO      14:12
`define BLN_PCTL_SRC_ID          24:15
`define BLN_PCTL_SRC_INC         40:25
`define BLN_PCTL_MSN             72:41
`define BLN_PCTL_HANDLE          88:73
`define BLN_PCTL_OFFSET          109:89
`define BLN_PCTL_LENGTH          130:110
`define BLN_PCTL_MSG_LEN         151:131
`define BLN_PCTL_ATTEMPT         159:152
`define BLN_PCTL_FLAG_URGENT     160

// outbound table to transmit scheduler: slot became sendable, and scheduler send operation
`define BLN_NOTE_W               62
`define BLN_NOTE_SLOT            9:0
`define BLN_NOTE_KEY             29:10
`define BLN_NOTE_ARRIVAL         61:30

// send result, one per send operation
`define BLN_SRES_W               207
`define BLN_SRES_VOID            0
`define BLN_SRES_MORE            1
`define BLN_SRES_SCHEDULED       2
`define BLN_SRES_GRANT_PRIO      5:3
`define BLN_SRES_SLOT            15:6
`define BLN_SRES_GEN             21:16
`define BLN_SRES_PEER            31:22
`define BLN_SRES_DST_INC         47:32
`define BLN_SRES_MSN             79:48
`define BLN_SRES_MSG_LEN         100:80
`define BLN_SRES_OFFSET          121:101
`define BLN_SRES_PAYLOAD         134:122
`define BLN_SRES_ADDR            198:135
`define BLN_SRES_ATTEMPT         206:199

// inbound state to grant scheduler events and promotion answers
`define BLN_GEV_W                108
`define BLN_GEV_KIND             1:0
`define BLN_GEV_SLOT             11:2
`define BLN_GEV_ARRIVAL          43:12
`define BLN_GEV_LENGTH           64:44
`define BLN_GEV_RECEIVED         85:65
`define BLN_GEV_GRANT            106:86
`define BLN_GEV_MATCH            107

`define BLN_GEV_ANSWER           2'd0
`define BLN_GEV_NEW              2'd1
`define BLN_GEV_DATA             2'd2
`define BLN_GEV_DONE             2'd3

// grant scheduler to inbound state operations
`define BLN_GOP_W                68
`define BLN_GOP_KIND             1:0
`define BLN_GOP_SLOT             11:2
`define BLN_GOP_ARRIVAL          43:12
`define BLN_GOP_GRANT            64:44
`define BLN_GOP_PRIO             67:65

`define BLN_GOP_GRANT_OP         2'd1
`define BLN_GOP_PROMOTE_READ     2'd2

// heap operations
`define BLN_HEAP_OP_INSERT       2'd1
`define BLN_HEAP_OP_EXTRACT      2'd2
`define BLN_HEAP_OP_REPLACE      2'd3

// malformed header reasons, one counter each
`define BLN_MALF_N               10
`define BLN_MALF_VERSION         0
`define BLN_MALF_TYPE            1
`define BLN_MALF_ENDPOINT        2
`define BLN_MALF_MSG_LEN         3
`define BLN_MALF_OFFSET          4
`define BLN_MALF_PAYLOAD_LEN     5
`define BLN_MALF_GRANT           6
`define BLN_MALF_RANGE           7
`define BLN_MALF_FLAGS           8
`define BLN_MALF_CODE            9

`endif
