"""Register map model of the register block, written from its document;
constants come from the C register header."""

import re
from pathlib import Path

HEADER = Path(__file__).resolve().parents[3] / "sw" / "include" / "als_regs.h"


def parse_header(path=HEADER):
    consts = {}
    for line in Path(path).read_text().splitlines():
        m = re.match(r"#define ALS_(\w+) (0x[0-9A-Fa-f]+)\b", line)
        if m:
            consts[m.group(1)] = int(m.group(2), 16)
    return consts


C = parse_header()

PORTS = 11
QUEUES = 44
CLASSES = 4


class Reg:
    def __init__(self, name, addr, mask, access, reset, port=None, lsb=0):
        self.name = name
        self.addr = addr
        self.mask = mask          # implemented bits
        self.access = access      # RW, RO, W1C, WO, WC
        self.reset = reset
        self.port = port          # cfg output that shows the value
        self.lsb = lsb            # position of the register inside that output


def _mask(bits):
    return (1 << bits) - 1


def registers():
    regs = [
        Reg("ID", C["REG_ID"], 0xFFFFFFFF, "RO", C["RST_ID"]),
        Reg("IRQ_ENABLE", C["REG_IRQ_ENABLE"], _mask(C["IRQ_W"]), "RW", 0),
        Reg("PORT_EN", C["REG_PORT_EN"], _mask(11), "RW", C["RST_PORT_EN"], "cfg_port_en"),
        Reg("PORT_ES", C["REG_PORT_ES"], _mask(11), "RW", C["RST_PORT_ES"], "cfg_port_es"),
        Reg("PORT_HOLD", C["REG_PORT_HOLD"], _mask(11), "RW", C["RST_PORT_HOLD"], "cfg_port_hold"),
        Reg("PORT_SHUFFLE", C["REG_PORT_SHUFFLE"], _mask(11), "RW", C["RST_PORT_SHUFFLE"],
            "cfg_port_shuffle"),
        Reg("HOST_CTRL", C["REG_HOST_CTRL"], 1, "RW", C["RST_HOST_CTRL"], "cfg_pcf_to_host"),
        Reg("SWITCH_MAC_LO", C["REG_SWITCH_MAC_LO"], 0xFFFFFFFF, "RW", C["RST_SWITCH_MAC_LO"],
            "cfg_switch_mac", 0),
        Reg("SWITCH_MAC_HI", C["REG_SWITCH_MAC_HI"], 0xFFFF, "RW", C["RST_SWITCH_MAC_HI"],
            "cfg_switch_mac", 32),
        Reg("RTAG_ETYPE", C["REG_RTAG_ETYPE"], 0xFFFF, "RW", C["RST_RTAG_ETYPE"], "cfg_rtag_etype"),
        Reg("PCF_ETYPE", C["REG_PCF_ETYPE"], 0xFFFF, "RW", C["RST_PCF_ETYPE"], "cfg_pcf_etype"),
        Reg("RSV_TT", C["REG_RSV_TT"], _mask(12), "RW", C["RST_RSV_TT"], "cfg_rsv_tt"),
        Reg("RSV_PCF", C["REG_RSV_PCF"], _mask(12), "RW", C["RST_RSV_PCF"], "cfg_rsv_pcf"),
        Reg("POOL_RSV_PCF", C["REG_POOL_RSV_PCF"], _mask(12), "RW", C["RST_POOL_RSV_PCF"],
            "cfg_pool_rsv_pcf"),
        Reg("POOL_RSV_RACE", C["REG_POOL_RSV_RACE"], _mask(12), "RW", C["RST_POOL_RSV_RACE"],
            "cfg_pool_rsv_race"),
        Reg("TB_RATE_LO", C["REG_TB_RATE_LO"], 0xFFFFFFFF, "RW", C["RST_TB_RATE_LO"], "cfg_tb_rate", 0),
        Reg("TB_RATE_HI", C["REG_TB_RATE_HI"], 0xFF, "RW", C["RST_TB_RATE_HI"], "cfg_tb_rate", 32),
        Reg("ICYCLE_LEN", C["REG_ICYCLE_LEN"], 0xFFFFFFFF, "RW", C["RST_ICYCLE_LEN"], "cfg_icycle_len"),
        Reg("CLUSTER_K", C["REG_CLUSTER_K"], 7, "RW", C["RST_CLUSTER_K"], "cfg_cluster_k"),
        Reg("TB_CORR_LO", C["REG_TB_CORR_LO"], 0xFFFFFFFF, "RW", 0, "cfg_tb_corr_offset", 0),
        Reg("TB_CORR_HI", C["REG_TB_CORR_HI"], 0xFFFFFFFF, "RW", 0, "cfg_tb_corr_offset", 32),
        Reg("TB_CORR_CTRL", C["REG_TB_CORR_CTRL"], 0, "WO", 0),
        Reg("SC_CTRL", C["REG_SC_CTRL"], 1, "RW", C["RST_SC_CTRL"], "cfg_sc_tt_en"),
        Reg("SC_STATUS", C["REG_SC_STATUS"], 3, "RO", 0),
        Reg("SEQ_WINDOW", C["REG_SEQ_WINDOW"], 0xFFFF, "RW", C["RST_SEQ_WINDOW"], "cfg_seq_window"),
        Reg("SEQ_RESYNC", C["REG_SEQ_RESYNC"], 0xFF, "RW", C["RST_SEQ_RESYNC"], "cfg_seq_resync"),
        Reg("FREE_CELLS", C["REG_FREE_CELLS"], _mask(12), "RO", 0),
        Reg("POOL_FREE", C["REG_POOL_FREE"], _mask(13), "RO", 0),
        Reg("CLUSTER_NS_HI", C["REG_CLUSTER_NS_HI"], 0xFFFFFFFF, "RO", 0),
        Reg("ICYCLE_NUM", C["REG_ICYCLE_NUM"], 0xFFFFFFFF, "RO", 0),
        Reg("TBL_ADDR", C["REG_TBL_ADDR"], 0xFFFF, "RW", 0, "table_req_addr"),
        Reg("TBL_STATUS", C["REG_TBL_STATUS"], 0x73, "RO", 0),
        Reg("ELOG_STATUS", C["REG_ELOG_STATUS"], 0x3F, "RO", 0),
        Reg("ELOG_TIME_LO", C["REG_ELOG_TIME_LO"], 0xFFFFFFFF, "RO", 0),
        Reg("ELOG_TIME_HI", C["REG_ELOG_TIME_HI"], 0xFFFFFFFF, "RO", 0),
        Reg("ELOG_INFO", C["REG_ELOG_INFO"], 0x8003FFFF, "RO", 0),
        Reg("ELOG_OVERFLOW", C["REG_ELOG_OVERFLOW"], 0xFFFFFFFF, "WC", 0),
        Reg("CNT_LOST", C["REG_CNT_LOST"], 0xFFFFFFFF, "WC", 0),
        Reg("IRQ_STATUS", C["REG_IRQ_STATUS"], _mask(C["IRQ_W"]), "W1C", 0),
    ]
    for p in range(PORTS):
        regs.append(Reg(f"FLOOD_MASK{p}", C["REG_FLOOD_MASK_BASE"] + 4 * p, _mask(11), "RW",
                        C["RST_FLOOD_NET"] & ~(1 << p), "cfg_flood_mask", 11 * p))
    quota = [C["RST_QUOTA_BE"], C["RST_QUOTA_RC"], C["RST_QUOTA_TT"], C["RST_QUOTA_PCF"]]
    for c in range(CLASSES):
        regs.append(Reg(f"QUOTA{c}", C["REG_QUOTA_BASE"] + 4 * c, _mask(12), "RW", quota[c],
                        "cfg_quota", 12 * c))
        regs.append(Reg(f"CLASS_CELLS{c}", C["REG_CLASS_CELLS_BASE"] + 4 * c, _mask(12), "RO", 0))
    qlim = [C["RST_QLIM_PCF"], C["RST_QLIM_RACE"], C["RST_QLIM_RC"], C["RST_QLIM_BE"]]
    for q in range(QUEUES):
        regs.append(Reg(f"QLIM{q}", C["REG_QLIM_BASE"] + 4 * q, _mask(12), "RW", qlim[q % 4],
                        "cfg_qlim_cells", 12 * q))
    for i in range(4):
        regs.append(Reg(f"TBL_DATA{i}", C["REG_TBL_DATA_BASE"] + 4 * i, 0xFFFFFFFF, "RW", 0,
                        "table_req_wdata", 32 * i))
    return regs


# Synchronization registers, answered by the synchronization unit: offset
# inside the block, implemented bits, access and reset value
def sync_registers():
    regs = [
        ("SYNC_CTRL", 0x1F, "RW", C["RST_SYNC_CTRL"]),
        ("SYNC_ID", 0xFFFFFFFF, "RW", C["RST_SYNC_ID"]),
        ("SYNC_PORTS", 0x3FF, "RW", C["RST_SYNC_PORTS"]),
        ("SYNC_MEMBERS", 0xFFFF, "RW", C["RST_SYNC_MEMBERS"]),
        ("SYNC_MAX_DELAY", 0xFFFFFF, "RW", C["RST_SYNC_MAX_DELAY"]),
        ("SYNC_ACCEPT", 0xFFFFFF, "RW", C["RST_SYNC_ACCEPT"]),
        ("SYNC_COMP_DELAY", 0xFFFF, "RW", C["RST_SYNC_COMP_DELAY"]),
        ("SYNC_THRESH", 0x1F1F, "RW", C["RST_SYNC_THRESH"]),
        ("SYNC_TIMERS", 0xFFFFFF, "RW", C["RST_SYNC_TIMERS"]),
        ("SYNC_RATE", 0x3F, "RW", C["RST_SYNC_RATE"]),
        ("SYNC_DMAC_LO", 0xFFFFFFFF, "RW", C["RST_SYNC_DMAC_LO"]),
        ("SYNC_DMAC_HI", 0xFFFF, "RW", C["RST_SYNC_DMAC_HI"]),
        ("SYNC_CM_PORTS", 0x3FF, "RW", C["RST_SYNC_CM_PORTS"]),
        ("SYNC_STATUS", 0xFFFFFF07, "RO", 0),
        ("SYNC_SEEN", 0xFFFFFFFF, "RO", 0),
        ("SYNC_LAST_CORR", 0xFFFFFFFF, "RO", 0),
        ("SYNC_RATE_ADJ", 0xFFFFFFFF, "RO", 0),
    ]
    out = [(name, C["REG_" + name] - C["REG_SYNC_CTRL"], mask, access, reset)
           for name, mask, access, reset in regs]
    for i in range(16):
        out.append((f"SYNC_SENDER_PORTS{i}", C["REG_SYNC_SENDER_PORTS_BASE"] - C["REG_SYNC_CTRL"] + 4 * i,
                    0x3FF, "RW", C["RST_SYNC_SENDER_PORTS"]))
    return out


def counter_number(code, index):
    return code * C["CNT_CODE_STRIDE"] + index


# Codes each stream group may report, from the counter table of the document
SYNC_REJECT_REASONS = 1 + max(v for k, v in C.items() if k.startswith("SYNC_REJ_"))
SYNC_INDEXES = {C["CEV_SYNC_REJECT"]: range(SYNC_REJECT_REASONS), C["CEV_SYNC_STATE"]: range(1, 7),
                C["CEV_SYNC_CLIQUE"]: range(2), C["CEV_SYNC_WINDOW"]: range(17),
                C["CEV_SYNC_ACCEPT"]: range(17)}
RX_CODES = [C[f"CEV_{n}"] for n in ("RX_OK", "RX_FCS", "RX_SYMBOL", "RX_RUNT", "RX_GIANT",
                                     "RX_ABORT", "RX_DISABLED")]
TX_CODES = [C[f"CEV_{n}"] for n in ("TX_OK", "TX_LATE", "TX_ABORT", "TT_MISS")]
FLOW_CODES = [C[f"CEV_{n}"] for n in ("FLOW_MAXLEN", "FLOW_ACCEPT", "FLOW_DUP", "FLOW_STALE",
                                       "FLOW_WINDOW", "FLOW_POLICED", "FLOW_OVERDUE", "FLOW_LATE")]
COUNT_MASK = (1 << C["CNT_COUNT_W"]) - 1
FLOW_COUNT_MASK = (1 << C["CNT_FLOW_COUNT_W"]) - 1


class CounterModel:
    """Counts events by counter number as the document defines them."""

    def __init__(self):
        self.count = {}
        self.sum = {}

    def event(self, code, index, value, summed):
        """summed: the stream is a port stream, whose banks keep value sums"""
        n = counter_number(code, index)
        # A QUEUE_FULL event carries the number of refused copies
        step = value if code == C["CEV_QUEUE_FULL"] else 1
        self.count[n] = self.count.get(n, 0) + step
        if summed:
            self.sum[n] = self.sum.get(n, 0) + value

    def write(self, n, count, total=0):
        """A table write sets the counter and its sum"""
        self.count[n] = count
        self.sum[n] = total

    def expect(self, n):
        code = n // C["CNT_CODE_STRIDE"]
        mask = FLOW_COUNT_MASK if code in FLOW_CODES else COUNT_MASK
        return self.count.get(n, 0) & mask, self.sum.get(n, 0) & COUNT_MASK


# Index range of every counter code, from the counter table of the interface
# specification: ports 0 to 10 (RX_DROP too), classes 0 to 3, queues 0 to
# 43, flows 0 to 1,023 and the synchronization indexes
PORT_CODES = RX_CODES + TX_CODES + [C["CEV_LOOKUP_MISS"], C["CEV_RX_DROP"]]
INDEX_RANGES = {code: range(PORTS) for code in PORT_CODES}
INDEX_RANGES.update({code: range(1024) for code in FLOW_CODES})
INDEX_RANGES.update({C["CEV_RX_NOCELL"]: range(CLASSES), C["CEV_QUEUE_FULL"]: range(QUEUES)})
INDEX_RANGES.update(SYNC_INDEXES)
