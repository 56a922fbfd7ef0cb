`ifndef OL_DEFS_VH
`define OL_DEFS_VH

// ports and contexts
`define OL_PORTS 9
`define OL_LINE_PORTS 8
`define OL_HOST_PORT 8
`define OL_PORT_W 4
`define OL_CTXS 17
`define OL_CTX_W 5
`define OL_HOST_CTX 16

// words, cells, buffer
`define OL_WORD_W 64
`define OL_BYTE_CNT_W 4
`define OL_CELLS 4096
`define OL_CELL_W 12
`define OL_CELL_BYTES 64
`define OL_CELL_BITS 512
`define OL_WORDS_PER_CELL 8
`define OL_WORD_IDX_W 3
`define OL_CELL_CNT_W 13
`define OL_LEN_W 14
`define OL_FANOUT_W 4
`define OL_STAGE_CELLS 3

// wheel
`define OL_SLOTS 18
`define OL_SLOT_W 5

// queues and descriptors
`define OL_DESCS 2048
`define OL_DESC_IDX_W 11
`define OL_DESC_CNT_W 12
`define OL_CLASSES 8
`define OL_CLASS_W 3
`define OL_SQS 32
`define OL_SQ_W 5
`define OL_QUEUES 40
`define OL_QUEUE_W 6

// tables
`define OL_STREAMS 256
`define OL_STREAM_W 8
`define OL_FDB_BUCKETS 512
`define OL_FDB_BUCKET_W 9
`define OL_FDB_WAYS 4
`define OL_MAC_W 48
`define OL_VID_W 12
`define OL_PCP_W 3
`define OL_SEQ_W 16
`define OL_HIST_W 5

// port rates
`define OL_RATE_W 2
`define OL_RATE_1G 2'd0
`define OL_RATE_2G5 2'd1
`define OL_RATE_5G 2'd2
`define OL_RATE_10G 2'd3

// xgmii characters
`define OL_XG_IDLE 8'h07
`define OL_XG_START 8'hFB
`define OL_XG_TERM 8'hFD
`define OL_XG_ERROR 8'hFE
`define OL_XG_PREAMBLE 8'h55
`define OL_SMD_E 8'hD5

// ethertypes
`define OL_TPID_VLAN 16'h8100
`define OL_ETYPE_RTAG 16'hF1C1

// frame limits
`define OL_MIN_FRAME 64
`define OL_DEF_MAX_FRAME 1522
`define OL_HOST_MIN_FRAME 14

// data word, ingress to ol_buf and ol_buf to egress
`define OL_DW_DATA 63:0
`define OL_DW_CNT 67:64
`define OL_DW_START 68
`define OL_DW_END 69
`define OL_DW_BAD 70
`define OL_DW_PCTX 71
`define OL_DW_W 72

// header record, ingress to ol_cls
`define OL_HDR_CTX 4:0
`define OL_HDR_DA 52:5
`define OL_HDR_SA 100:53
`define OL_HDR_VID 112:101
`define OL_HDR_PCP 115:113
`define OL_HDR_TAGGED 116
`define OL_HDR_SHORT 117
`define OL_HDR_PREEMPT 118
`define OL_HDR_DIR 127:119
`define OL_HDR_W 128

// tag record, ingress to ol_frer
`define OL_TAG_CTX 4:0
`define OL_TAG_RTAG 5
`define OL_TAG_SEQ 21:6
`define OL_TAG_SHORT 22
`define OL_TAG_W 23

// learn record, ingress to ol_cls
`define OL_LRN_SA 47:0
`define OL_LRN_VID 59:48
`define OL_LRN_PORT 63:60
`define OL_LRN_W 64

// classification result, ol_cls to ol_frer
`define OL_CLS_CTX 4:0
`define OL_CLS_HIT 5
`define OL_CLS_HANDLE 13:6
`define OL_CLS_MAP 22:14
`define OL_CLS_CLASS 25:23
`define OL_CLS_SQ_VALID 26
`define OL_CLS_SQ 31:27
`define OL_CLS_CT_MAP 40:32
`define OL_CLS_GEN 41
`define OL_CLS_RCV 42
`define OL_CLS_RM_MAP 51:43
`define OL_CLS_TAGGED 52
`define OL_CLS_SHORT 53
`define OL_CLS_W 54

// forwarding request, ol_frer to ol_qm: classification result plus these
`define OL_FWD_PASS 54
`define OL_FWD_RTAG 55
`define OL_FWD_SEQ 71:56
`define OL_FWD_W 72

// head record, ol_buf to ol_qm
`define OL_HEAD_CTX 4:0
`define OL_HEAD_CELL 16:5
`define OL_HEAD_AFTER_PRE 17
`define OL_HEAD_W 18

// end record, ol_buf to ol_qm and ol_frer
`define OL_END_CTX 4:0
`define OL_END_CELL 16:5
`define OL_END_BAD 17
`define OL_END_LEN 31:18
`define OL_END_W 32

// link entry of a buffer cell
`define OL_LINK_NEXT 11:0
`define OL_LINK_LAST 12
`define OL_LINK_CNT 19:13
`define OL_LINK_BAD 20
`define OL_LINK_W 21

// progress register of an ingress context, loaded from the write bus
`define OL_PROG_HEAD 11:0
`define OL_PROG_CELL 23:12
`define OL_PROG_FILL 30:24
`define OL_PROG_COMPLETE 31
`define OL_PROG_NEXT 43:32
`define OL_PROG_FINAL 44
`define OL_PROG_BAD 45
`define OL_PROG_HOLD 46
`define OL_PROG_GATE 58:47
`define OL_PROG_W 59

// cells of one frame counted in the buffer
`define OL_COUNT_W 9

// admission answer, ol_qm to ol_buf
`define OL_ANS_CTX 4:0
`define OL_ANS_FANOUT 8:5
`define OL_ANS_MAP 17:9
`define OL_ANS_W 18

// descriptor, ol_qm to ol_buf and on to egress
`define OL_DESC_HEAD 11:0
`define OL_DESC_CTX 16:12
`define OL_DESC_FANOUT 20:17
`define OL_DESC_CT 21
`define OL_DESC_BAD 22
`define OL_DESC_LEN 36:23
`define OL_DESC_RTAG_OP 38:37
`define OL_DESC_SEQ 54:39
`define OL_DESC_TAGGED 55
`define OL_DESC_QUEUE 61:56
`define OL_DESC_SRC 65:62
`define OL_DESC_W 66

// r-tag edit operations
`define OL_RTAG_NONE 2'd0
`define OL_RTAG_INSERT 2'd1
`define OL_RTAG_REMOVE 2'd2

// stream configuration word
`define OL_SCFG_MAP 8:0
`define OL_SCFG_CLASS 11:9
`define OL_SCFG_SQ_VALID 12
`define OL_SCFG_SQ 17:13
`define OL_SCFG_GEN 18
`define OL_SCFG_RCV 19
`define OL_SCFG_RM_MAP 28:20
`define OL_SCFG_HIST 36:32
`define OL_SCFG_RESET 52:37
`define OL_SCFG_W 64

// frer recovery state row
`define OL_FRST_RCV 0
`define OL_FRST_HIST 5:1
`define OL_FRST_RESET 21:6
`define OL_FRST_ANY 22
`define OL_FRST_SEQ 38:23
`define OL_FRST_HISTORY 70:39
`define OL_FRST_LAST 86:71
`define OL_FRST_GEN 94:87
`define OL_FRST_PASSES 110:95
`define OL_FRST_W 111

// frer counter event
`define OL_FREV_STREAM 7:0
`define OL_FREV_PASSED 8
`define OL_FREV_DISCARDED 9
`define OL_FREV_OOO 10
`define OL_FREV_ROGUE 11
`define OL_FREV_TAGLESS 12
`define OL_FREV_RESET 13
`define OL_FREV_LOST 45:14
`define OL_FREV_W 46

// frer counters of one stream, 32 bits each
`define OL_FRCNT_PASSED 31:0
`define OL_FRCNT_DISCARDED 63:32
`define OL_FRCNT_OOO 95:64
`define OL_FRCNT_ROGUE 127:96
`define OL_FRCNT_LOST 159:128
`define OL_FRCNT_TAGLESS 191:160
`define OL_FRCNT_RESETS 223:192
`define OL_FRCNT_W 224
`define OL_FRER_TICK_W 13

// stream table key
`define OL_SKEY_DA 47:0
`define OL_SKEY_VID 59:48
`define OL_SKEY_VALID 60
`define OL_SKEY_W 61

// fdb host command
`define OL_FDB_OP_W 2
`define OL_FDB_OP_INSERT 2'd1
`define OL_FDB_OP_DELETE 2'd2
`define OL_FDB_OP_LOOKUP 2'd3
`define OL_FDB_RES_W 2
`define OL_FDB_RES_DONE 2'd0
`define OL_FDB_RES_MISS 2'd1
`define OL_FDB_RES_FULL 2'd2

// learn failures of one cycle, up to one a port and one full bucket
`define OL_LFAIL_W 4

// receive counter events, one strobe each per port
`define OL_RXEV_GOOD 0
`define OL_RXEV_FCS 1
`define OL_RXEV_RUNT 2
`define OL_RXEV_OVERSIZE 3
`define OL_RXEV_CODE 4
`define OL_RXEV_DROP 5
`define OL_RXEV_W 27

// per-port configuration fields
`define OL_PCP_MAP_W 24
`define OL_RESET_CYCLES 4200

// mac merge configuration, ol_csr to ol_rx and ol_tx of each line port
`define OL_MMCFG_TX_EN 0
`define OL_MMCFG_RX_EN 1
`define OL_MMCFG_VERIFY_DIS 2
`define OL_MMCFG_HOLD 3
`define OL_MMCFG_ADD_FRAG 5:4
`define OL_MMCFG_VLIMIT 8:6
`define OL_MMCFG_VTIME 24:9
`define OL_MMCFG_W 25
`define OL_ADD_FRAG_W 2
`define OL_VLIMIT_W 3
`define OL_VTIME_W 16
`define OL_VTIME_UNIT 512

// mac merge status, ol_tx to ol_csr
`define OL_MMST_VERIFY 2:0
`define OL_MMST_ACTIVE 3
`define OL_MMST_W 4

// verify status values
`define OL_VST_UNKNOWN 3'd0
`define OL_VST_INITIAL 3'd1
`define OL_VST_VERIFYING 3'd2
`define OL_VST_SUCCEEDED 3'd3
`define OL_VST_FAILED 3'd4
`define OL_VST_DISABLED 3'd5

// smd and fragment count codes
`define OL_SMD_V 8'h07
`define OL_SMD_R 8'h19
`define OL_SMD_S0 8'hE6
`define OL_SMD_S1 8'h4C
`define OL_SMD_S2 8'h7F
`define OL_SMD_S3 8'hB3
`define OL_SMD_C0 8'h61
`define OL_SMD_C1 8'h52
`define OL_SMD_C2 8'h9E
`define OL_SMD_C3 8'h2A
`define OL_FRAG_C0 8'hE6
`define OL_FRAG_C1 8'h4C
`define OL_FRAG_C2 8'h7F
`define OL_FRAG_C3 8'hB3
// fcs register value of the mcrc: its last two octets on the wire are inverted
`define OL_MCRC_XOR 32'hFFFF0000

// received mpacket kinds, from the smd
`define OL_MPK_W 3
`define OL_MPK_E 3'd0
`define OL_MPK_S 3'd1
`define OL_MPK_C 3'd2
`define OL_MPK_V 3'd3
`define OL_MPK_R 3'd4
`define OL_MPK_BAD 3'd5

// mac merge receive counter events, after the receive events
`define OL_RXEV_ASSY_ERR 6
`define OL_RXEV_SMD_ERR 7
`define OL_RXEV_ASSY_OK 8
`define OL_RXEV_FRAG 9
`define OL_RXEV_MM_DROP 10

// receive drop cause with OL_RXEV_DROP, frame length with OL_RXEV_GOOD
`define OL_RXEV_CAUSE 12:11
`define OL_RXEV_LEN 26:13
`define OL_RXDROP_W 2
`define OL_RXDROP_DIS 2'd0
`define OL_RXDROP_FULL 2'd1
`define OL_RXDROP_BACKLOG 2'd2

// transmit counter events, one strobe each per port
`define OL_TXEV_FRAME 0
`define OL_TXEV_UNDERRUN 1
`define OL_TXEV_FRAG 2
`define OL_TXEV_HOLD 3
`define OL_TXEV_MM_DROP 4
`define OL_TXEV_VERIFY_CHG 5
// bytes of the frame counted by OL_TXEV_FRAME, as it left
`define OL_TXEV_LEN 19:6
`define OL_TXEV_W 20

// admission refusal kinds, one per refused copy and egress port
`define OL_ADMK_W 2
`define OL_ADMK_LINK 2'd0
`define OL_ADMK_DESC 2'd1
`define OL_ADMK_CELL 2'd2
`define OL_ADMK_LIMIT 2'd3

// prepared transmit word, ol_tx_feed to ol_tx_emit
`define OL_TXE_DATA 63:0
`define OL_TXE_CNT 67:64
`define OL_TXE_FIRST 68
`define OL_TXE_LAST 69
`define OL_TXE_BAD 70
`define OL_TXE_CT 71
`define OL_TXE_CRC 103:72
`define OL_TXE_OFF 117:104
`define OL_TXE_CELLS 119:118
`define OL_TXE_W 120

// cells finished by the transmitter of one channel in a cycle, ol_tx to ol_buf
`define OL_DONE_W 3

// transmit charge report of one channel, ol_tx and the host port to ol_qm
`define OL_CHG_BUSY 0
`define OL_CHG_HELD 1
`define OL_CHG_DONE 2
`define OL_CHG_BYTES 7:3
`define OL_CHG_QUEUE 13:8
`define OL_CHG_W 14
`define OL_CHG_BYTES_W 5
// preamble, SFD and the minimum gap, charged once per frame sent
`define OL_CHG_OVERHEAD 20

// shaper parameters of one stream queue, ol_csr to ol_qm
`define OL_SHP_SLOPE 31:0
`define OL_SHP_HI 63:32
`define OL_SHP_LO 95:64
`define OL_SHP_EN 96
`define OL_SHP_W 97
`define OL_CREDIT_W 32
`define OL_CREDIT_FRAC 16

// r-tag fields
`define OL_RTAG_BYTES 6
`define OL_MIN_DATA 60

`endif
