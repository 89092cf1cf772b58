"""Encoding of the sequencer microcode and the default sequences.

Top-level tests program these sequences into the sequence table. Each
instruction is one 32-bit word: op [31:28], cmd [27:24], mr_addr [23:16],
mr_data [15:8], wait_cycles [7:0].
"""

# commands
CMD_NOP, CMD_ACT, CMD_RD, CMD_WR, CMD_PRE, CMD_PREA, CMD_REFPB, CMD_REFAB = range(8)
CMD_MRW, CMD_MRR, CMD_MPC, CMD_PDE, CMD_PDX, CMD_SRE, CMD_SRX = range(8, 15)

# microcode
OP_CMD, OP_WAIT, OP_WAIT_T, OP_BLOCK, OP_RELEASE, OP_DRAIN, OP_HOLD = range(7)
OP_PREA, OP_REFAB, OP_FREQ, OP_PHYINIT, OP_LOAD, OP_POWER, OP_JOIN = range(7, 14)
OP_END = 15
WT_MRW, WT_MRR, WT_MRD, WT_RP, WT_RPAB, WT_RFCPB, WT_RFCAB = range(7)
WT_XP, WT_CKE, WT_XSR, WT_SR, WT_RCD, WT_PPD = range(7, 13)

SEQ_INIT, SEQ_SWITCH, SEQ_PDE, SEQ_PDX, SEQ_SRE, SEQ_SRX = range(6)
PWR_ACTIVE, PWR_PD, PWR_SR = 0, 1, 2


def instr(op, cmd=0, mr_addr=0, mr_data=0, wait=0):
    return dict(op=op, cmd=cmd, mr_addr=mr_addr, mr_data=mr_data, wait=wait)


def encode(i):
    return (i["op"] << 28) | (i["cmd"] << 24) | (i["mr_addr"] << 16) | (i["mr_data"] << 8) | i["wait"]


# default sequences, also the ones the top-level tests program
INIT_SEQ = [
    instr(OP_LOAD),
    instr(OP_PHYINIT),
    instr(OP_WAIT, wait=20),
    instr(OP_CMD, CMD_MRW, 0x01, 0x34),
    instr(OP_WAIT_T, mr_data=WT_MRW),
    instr(OP_CMD, CMD_MRW, 0x02, 0x1B),
    instr(OP_WAIT_T, mr_data=WT_MRW),
    instr(OP_CMD, CMD_MPC, 0x00, 0x4F, wait=30),
    instr(OP_CMD, CMD_MPC, 0x00, 0x51),
    instr(OP_WAIT_T, mr_data=WT_MRD),
    instr(OP_REFAB),
    instr(OP_WAIT_T, mr_data=WT_RFCAB),
    instr(OP_POWER, mr_data=PWR_ACTIVE),
    instr(OP_END),
]
SWITCH_SEQ = [
    instr(OP_BLOCK),
    instr(OP_DRAIN),
    instr(OP_PREA),
    instr(OP_WAIT_T, mr_data=WT_RPAB),
    instr(OP_CMD, CMD_MRW, 0x0D, 0x40),
    instr(OP_WAIT_T, mr_data=WT_MRW),
    instr(OP_CMD, CMD_MRW, 0x01, 0x56),
    instr(OP_WAIT_T, mr_data=WT_MRW),
    instr(OP_JOIN),
    instr(OP_LOAD),
    instr(OP_FREQ),
    instr(OP_WAIT, wait=4),
    instr(OP_RELEASE),
    instr(OP_END),
]
HOLD_SWITCH_SEQ = [
    instr(OP_BLOCK),
    instr(OP_HOLD, wait=2),
    instr(OP_PREA, wait=3),
    instr(OP_JOIN),
    instr(OP_LOAD),
    instr(OP_FREQ),
    instr(OP_RELEASE),
    instr(OP_END),
]
PDE_SEQ = [
    instr(OP_CMD, CMD_PDE),
    instr(OP_POWER, mr_data=PWR_PD),
    instr(OP_WAIT_T, mr_data=WT_CKE),
    instr(OP_END),
]
PDX_SEQ = [
    instr(OP_CMD, CMD_PDX),
    instr(OP_WAIT_T, mr_data=WT_XP),
    instr(OP_POWER, mr_data=PWR_ACTIVE),
    instr(OP_END),
]
SRE_SEQ = [
    instr(OP_PREA),
    instr(OP_WAIT_T, mr_data=WT_RPAB),
    instr(OP_CMD, CMD_SRE),
    instr(OP_POWER, mr_data=PWR_SR),
    instr(OP_WAIT_T, mr_data=WT_SR),
    instr(OP_END),
]
SRX_SEQ = [
    instr(OP_CMD, CMD_SRX),
    instr(OP_WAIT_T, mr_data=WT_XSR),
    instr(OP_POWER, mr_data=PWR_ACTIVE),
    instr(OP_END),
]


class Program:
    def __init__(self, switch_seq=SWITCH_SEQ, init_seq=INIT_SEQ):
        self.words = [encode(instr(OP_END))] * 64
        self.entry = [0] * 6
        self.seqs = {}
        pc = 0
        for entry, seq in ((SEQ_INIT, init_seq), (SEQ_SWITCH, switch_seq), (SEQ_PDE, PDE_SEQ),
                           (SEQ_PDX, PDX_SEQ), (SEQ_SRE, SRE_SEQ), (SEQ_SRX, SRX_SEQ)):
            self.entry[entry] = pc
            self.seqs[entry] = seq
            for i in seq:
                self.words[pc] = encode(i)
                pc += 1
            pc += 1
        assert pc <= 64
