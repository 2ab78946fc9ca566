#!/usr/bin/env python3
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import fg_top as ft  # noqa: E402
from fg_top import REG, RESP_OKAY, RESP_SLVERR  # noqa: E402

# name: (access, reset, mask of the readable fields)
ACCESS = {
    'BUILD': ('RO', None, 0xFFFF0FFF),
    'CTRL': ('RW', 0, 0x1),
    'STATUS': ('RO', 0, 0x1F),
    'ERROR': ('W1C', 0, 0xFF),
    'IRQ_STATUS': ('W1C', 0, 0x7F),
    'IRQ_ENABLE': ('RW', 0, 0x7F),
    'LATENCY': ('RO', 0, 0xFFFFFFFF),
    'DESC_START_LO': ('RW', 0, 0xFFFFFFFF),
    'DESC_START_HI': ('RW', 0, 0xFFFFFFFF),
    'DESC_SNAPSHOTS': ('RW', 0, 0x1FFFF),
    'DESC_DECIM': ('RW', 0, 0x1FF),
    'DESC_RHO': ('RW', 0, 0xFFFF),
    'DESC_MODE': ('RW', 0, 0x70F73),
    'DESC_ID': ('RW', 0, 0xFFFF),
    'DESC_PUSH': ('PUSH', 0, 0x107),
    'PUSH_SEQ': ('RO', 0, 0xFFFFFFFF),
    'LEVELS': ('RO', 0x200000, 0x3F001F),
    'TIME_LO': ('RO', 0, 0xFFFFFFFF),
    'TIME_HI': ('RO', 0, 0xFFFFFFFF),
    'PPS_TIME_LO': ('RW', 0, 0xFFFFFFFF),
    'PPS_TIME_HI': ('RW', 0, 0xFFFFFFFF),
    'PPS_ARM': ('ARM', 0, 0x1),
    'AUTO_THRESH': ('RW', 0x400, 0xFFFF),
    'NOISE_FLOOR': ('RW', 0x10000, 0xFFFFFFFF),
    'SIGNAL_FLOOR': ('RW', 1, 0xFFFFFFFF),
    'DEAD_FLOOR': ('RW', 0, 0xFFFF),
    'DEPTH_THRESH': ('RW', 0x98000000, 0xFFFFFFFF),
    'COUNT_RULE': ('RW', 0, 0x1),
    'MERGE_SEP': ('RW', 24, 0x3F),
    'CFG_COMMIT': ('COMMIT', 0, 0x1),
    'RING_BASE_LO': ('RW', 0, 0xFFFFFF00),
    'RING_BASE_HI': ('RW', 0, 0xFF),
    'RING_LOG2_SIZE': ('RW', 0, 0x1F),
    'RING_HEAD': ('RO', 0, 0xFFFFFFFF),
    'RING_TAIL': ('RW', 0, 0xFFFFFFFF),
    'RING_ISSUE': ('RO', 0, 0xFFFFFFFF),
    'DUMP_BASE_LO': ('RW', 0, 0xFFFFF000),
    'DUMP_BASE_HI': ('RW', 0, 0xFF),
    'DUMP_STRIDE': ('RW', 0, 0xFFFFF000),
    'EXPORT_BASE_LO': ('RW', 0, 0xFFFFF000),
    'EXPORT_BASE_HI': ('RW', 0, 0xFF),
    'EXPORT_STRIDE': ('RW', 0, 0xFFFFF000),
    'BUS_ERR_ADDR_LO': ('RO', 0, 0xFFFFFFFF),
    'BUS_ERR_ADDR_HI': ('RO', 0, 0xFF),
    'BUS_ERR_INFO': ('RO', 0, 0x3FFFF),
    'CNT_PUSH_REFUSED': ('RC', 0, 0xFFFFFFFF),
    'CNT_LATE': ('RC', 0, 0xFFFFFFFF),
    'CNT_OVERRUN': ('RC', 0, 0xFFFFFFFF),
    'CNT_RATE_DROP': ('RC', 0, 0xFFFFFFFF),
    'CNT_RECORDS': ('RC', 0, 0xFFFFFFFF),
    'CNT_BUS_ERR': ('RC', 0, 0xFFFFFFFF),
    'CNT_PROFILE': ('RC', 0, 0xFFFFFFFF),
    'CNT_EXPORT_SKIP': ('RC', 0, 0xFFFFFFFF),
    'POL_RATIO': ('RW', 0x4000, 0xFFFF),
    'POL_EL_MIN': ('RW', 500, 0xFFFF),
}
# registers that fg_top does not name
COUPLE_REGS = {'COUPLE_STATUS': (ft.fm.REG_COUPLE_STATUS, 'RO', 0, 0x107),
               'COUPLE_SEQ': (ft.fm.REG_COUPLE_SEQ, 'RO', 0, 0xFFFFFFFF)}
COUPLE_MASK = 0x3FFFF
GRID_MASKS = [0xFFFF, 0xFFFF, 0x3FF, 0xFFFF, 0xFFFF, 0x7F, 0x7FFFFF, 0x7FFFFF]
PATTERNS = [0xFFFFFFFF, 0xA5A5A5A5, 0x5A5A5A5A, 0x00000000]


def build_word(build):
    return 0x46470000 | (build.m_max << 8) | build.n


def mapped(build):
    """Every mapped address with its access, reset value and field mask."""
    table = {}
    for name, (access, reset, mask) in ACCESS.items():
        table[REG[name]] = (name, access, build_word(build) if name == 'BUILD' else reset, mask)
    for p in range(4):
        for index, mask in enumerate(GRID_MASKS):
            name = '%s[%d]' % (ft.GRID_REGS[index], p)
            table[ft.GRID_BASE + ft.GRID_PITCH * p + 4 * index] = (name, 'RW', 0, mask)
        table[ft.fm.REG_RECENTRE + 4 * p] = ('RECENTRE[%d]' % p, 'RW',
                                           build.recentre_along | build.recentre_across << 16,
                                           0x7F007F)
    for k in range(build.k):
        table[ft.ALPHA_BASE + 4 * k] = ('ALPHA[%d]' % k, 'RW', 0, 0xFFFF)
    for n in range(build.n):
        table[ft.CAL_BASE + 8 * n] = ('CAL_RE[%d]' % n, 'RW', 0x10000, 0x3FFFF)
        table[ft.CAL_BASE + 8 * n + 4] = ('CAL_IM[%d]' % n, 'RW', 0, 0x3FFFF)
    for name, (addr, access, reset, mask) in COUPLE_REGS.items():
        table[addr] = (name, access, reset, mask)
    for m in range(build.n):
        for n in range(build.n):
            table[couple_address(build, m, n)] = ('COUPLE_RE[%d][%d]' % (m, n), 'RW',
                                                  0x10000 if m == n else 0, COUPLE_MASK)
            table[couple_address(build, m, n, True)] = ('COUPLE_IM[%d][%d]' % (m, n), 'RW', 0,
                                                        COUPLE_MASK)
    return table


def couple_address(build, m, n, imaginary=False):
    return ft.fm.couple_address(build, m, n, imaginary)


def unmapped(build):
    table = mapped(build)
    return [a for a in range(0, 0x1000, 4) if a not in table]


def reset_values(s, build):
    for addr, (name, access, reset, mask) in sorted(mapped(build).items()):
        s.rd(addr, reset, 0xFFFFFFFF)


def access_types(s, build):
    table = mapped(build)
    # read-write fields, unlisted bits read as zero
    for addr, (name, access, reset, mask) in sorted(table.items()):
        if access != 'RW':
            continue
        for pattern in PATTERNS:
            if name in ('DUMP_STRIDE', 'EXPORT_STRIDE'):
                pattern &= 0xFFFFF000
            if name == 'RING_LOG2_SIZE':
                pattern &= 0xF
            s.wr(addr, pattern)
            s.rd(addr, pattern & mask)
        s.wr(addr, reset)
        s.rd(addr, reset)
    # byte strobes
    addr = REG['DESC_START_LO']
    s.wr(addr, 0x11223344)
    for lane in range(4):
        s.wrx(addr, 0xFFFFFFFF & ~(0xFF << (8 * lane)) | (0xA0 + lane) << (8 * lane),
              1 << lane, RESP_OKAY)
    s.rd(addr, 0xA3A2A1A0)
    s.wrx(addr, 0x55667788, 0x0, RESP_OKAY)
    s.rd(addr, 0xA3A2A1A0)
    s.wrx(addr, 0x55667788, 0xC, RESP_OKAY)
    s.rd(addr, 0x5566A1A0)
    s.wr(addr, 0)
    # byte strobes on a coupling coefficient, whose lanes hold bits 7:0, 15:8 and 17:16
    addr = couple_address(build, 1, 2)
    s.wr(addr, 0x12345)
    s.rd(addr, 0x12345)
    s.wrx(addr, 0xFFFFFFAB, 0x1, RESP_OKAY)
    s.rd(addr, 0x123AB)
    s.wrx(addr, 0xFFFFCDFF, 0x2, RESP_OKAY)
    s.rd(addr, 0x1CDAB)
    s.wrx(addr, 0xFFFEFFFF, 0x4, RESP_OKAY)
    s.rd(addr, 0x2CDAB)
    s.wrx(addr, 0xFFFFFFFF, 0x8, RESP_OKAY)
    s.rd(addr, 0x2CDAB)
    s.wrx(addr, 0xFFFFFFFF, 0x0, RESP_OKAY)
    s.rd(addr, 0x2CDAB)
    s.wrx(addr, 0x00015500, 0x6, RESP_OKAY)
    s.rd(addr, 0x155AB)
    s.wr(addr, 0)
    s.rd(addr, 0)
    addr = couple_address(build, build.n - 1, build.n - 1, True)
    s.wrx(addr, 0x0003C3A5, 0x5, RESP_OKAY)
    s.rd(addr, 0x300A5)
    s.wr(addr, 0)
    # read-only registers ignore writes with OKAY
    for addr, (name, access, reset, mask) in sorted(table.items()):
        if access == 'RO':
            s.wrx(addr, 0xFFFFFFFF, 0xF, RESP_OKAY)
            s.rd(addr, reset)
    # counters and write-one-to-clear registers: nothing is set yet
    for addr, (name, access, reset, mask) in sorted(table.items()):
        if access in ('RC', 'W1C'):
            s.wr(addr, 0xFFFFFFFF)
            s.rd(addr, 0)
    # a refused push counts and is visible in its response
    s.wr(REG['DESC_SNAPSHOTS'], 63)
    s.wr(REG['DESC_DECIM'], 1)
    s.wr(REG['DESC_MODE'], 2 << 8)
    s.wr(REG['DESC_PUSH'], 1)
    s.rd(REG['DESC_PUSH'], ft.PUSH_DONE | ft.PUSH_RANGE, 0x107)
    s.rd(REG['CNT_PUSH_REFUSED'], 1)
    s.rd(REG['CNT_PUSH_REFUSED'], 1)
    s.wr(REG['CNT_PUSH_REFUSED'], 0x1234)
    s.rd(REG['CNT_PUSH_REFUSED'], 0)
    s.rd(REG['ERROR'], 1 << ft.ERROR_BITS['PUSH_RANGE'])
    s.wrx(REG['ERROR'], 0xFFFFFFFF, 0x0, RESP_OKAY)
    s.rd(REG['ERROR'], 1 << ft.ERROR_BITS['PUSH_RANGE'])
    s.rd(REG['IRQ_STATUS'], 1 << ft.IRQ_BITS['PUSH'])
    s.add('irq', 0)
    s.wr(REG['IRQ_ENABLE'], 1 << ft.IRQ_BITS['PUSH'])
    s.add('irq', 1)
    s.wr(REG['ERROR'], 0xFF & ~(1 << ft.ERROR_BITS['PUSH_RANGE']))
    s.rd(REG['ERROR'], 1 << ft.ERROR_BITS['PUSH_RANGE'])
    s.wr(REG['ERROR'], 1 << ft.ERROR_BITS['PUSH_RANGE'])
    s.rd(REG['ERROR'], 0)
    s.wr(REG['IRQ_STATUS'], 1 << ft.IRQ_BITS['PUSH'])
    s.rd(REG['IRQ_STATUS'], 0)
    s.add('irq', 0)
    s.wr(REG['IRQ_ENABLE'], 0)
    s.rd(REG['LEVELS'], 0x200000)
    s.rd(REG['PUSH_SEQ'], 0)
    # fields in range, but every grid profile at its reset value is not valid
    s.wr(REG['DESC_SNAPSHOTS'], 64)
    s.wr(REG['DESC_PUSH'], 1)
    s.rd(REG['DESC_PUSH'], ft.PUSH_DONE | ft.PUSH_RANGE, 0x107)
    s.rd(REG['CNT_PUSH_REFUSED'], 1)
    s.rd(REG['ERROR'], 1 << ft.ERROR_BITS['PUSH_RANGE'])
    s.rd(REG['CNT_PROFILE'], 0)
    s.wr(REG['CNT_PUSH_REFUSED'], 0)
    s.wr(REG['ERROR'], 1 << ft.ERROR_BITS['PUSH_RANGE'])
    s.wr(REG['IRQ_STATUS'], 1 << ft.IRQ_BITS['PUSH'])
    s.rd(REG['LEVELS'], 0x200000)
    # writes without byte strobes do nothing
    s.wrx(REG['DESC_PUSH'], 1, 0x0, RESP_OKAY)
    s.rd(REG['CNT_PUSH_REFUSED'], 0)
    s.wrx(REG['PPS_ARM'], 1, 0x0, RESP_OKAY)
    s.rd(REG['PPS_ARM'], 0)
    s.wrx(REG['CFG_COMMIT'], 1, 0x0, RESP_OKAY)
    s.rd(REG['CFG_COMMIT'], 0)
    # the two low address bits are ignored
    for offset in (1, 2, 3):
        s.rd(REG['BUILD'] + offset, build_word(build))
    # PPS arm and disarm read back through the armed bit and STATUS, and both
    # bits at once disarm
    s.wr(REG['PPS_ARM'], 1)
    s.wr(REG['PPS_ARM'], 3)
    s.rd(REG['PPS_ARM'], 0)
    s.wr(REG['PPS_ARM'], 1)
    s.rd(REG['PPS_ARM'], 1)
    s.rd(REG['STATUS'], 1 << 3, 1 << 3)
    s.wr(REG['PPS_ARM'], 2)
    s.rd(REG['PPS_ARM'], 0)
    s.rd(REG['STATUS'], 0, 1 << 3)
    # a configuration commit is pending until a dwell starts
    s.wr(REG['CFG_COMMIT'], 1)
    s.rd(REG['CFG_COMMIT'], 1)
    s.rd(REG['STATUS'], 1 << 4, 1 << 4)
    # the commit freezes the pending coupling set, and a cancel before any start frees it
    status = ft.fm.REG_COUPLE_STATUS
    frozen = ft.fm.COUPLE_ARMED | ft.fm.COUPLE_FROZEN
    addr = couple_address(build, 0, 1)
    s.rd(status, frozen)
    s.wrx(addr, 0x1234, 0xF, RESP_SLVERR)
    s.rd(addr, 0)
    # a refused write without byte strobes is refused all the same
    s.wrx(addr, 0x1234, 0x0, RESP_SLVERR)
    s.rd(addr, 0)
    s.wr(REG['CFG_COMMIT'], 2)
    s.rd(REG['CFG_COMMIT'], 0)
    s.rd(REG['STATUS'], 0, 1 << 4)
    s.rd(status, 0)
    s.wr(addr, 0x1234)
    s.rd(addr, 0x1234)
    s.wr(addr, 0)
    # a cancel with nothing armed does nothing, and both bits arm
    s.wr(REG['CFG_COMMIT'], 2)
    s.rd(status, 0)
    s.wr(REG['CFG_COMMIT'], 3)
    s.rd(REG['CFG_COMMIT'], 1)
    s.rd(status, frozen)
    s.rd(ft.fm.REG_COUPLE_SEQ, 0)
    s.wrx(addr, 0x1234, 0xF, RESP_SLVERR)
    s.rd(addr, 0)
    # the time counter holds still without beats
    s.rd(REG['TIME_LO'], 0)
    s.rd(REG['TIME_HI'], 0)


def unmapped_accesses(s, build):
    beyond = [a for a in range(0x800, 0x1000, 4) if a in unmapped(build)]
    if beyond != (list(range(0xB20, 0x1000, 4)) if build.name == 'small' else []):
        raise SystemExit('the coupling window leaves 0x%03x to 0x%03x unmapped'
                         % (beyond[0], beyond[-1]) if beyond else 'the window fills 0x800 to 0xFFF')
    for addr in unmapped(build):
        s.rdx(addr, 0, 0, RESP_SLVERR)
        s.wrx(addr, 0xFFFFFFFF, 0xF, RESP_SLVERR)
    # the coupling window ends at the last word of the large build
    last = couple_address(build, build.n - 1, build.n - 1, True)
    if build.name == 'large' and last != 0xFFC:
        raise SystemExit('the large build\'s window ends at 0x%03x' % last)
    s.wrx(last, 0x2AAAA, 0xF, RESP_OKAY)
    s.rdx(last, 0x2AAAA, 0xFFFFFFFF, RESP_OKAY)
    s.wr(last, 0)
    # nothing changed behind the refused writes
    reset_values(s, build)


def first_access(s, build):
    table = mapped(build)
    # a read in the first clock after reset
    s.add('reset', 4, 0)
    s.rd(REG['BUILD'], build_word(build))
    # a write in the first clock after reset, then its read-back
    s.add('reset', 7, 0)
    s.wr(REG['DESC_ID'], 0xBEEF)
    s.rd(REG['DESC_ID'], 0xBEEF)
    # state written before a reset is gone after it
    s.wr(REG['AUTO_THRESH'], 0x1234)
    s.wr(REG['IRQ_ENABLE'], 0x7F)
    s.wr(REG['RING_LOG2_SIZE'], 3)
    s.add('reset', 1, 0)
    s.rd(REG['AUTO_THRESH'], 0x400)
    for addr, (name, access, reset, mask) in sorted(table.items()):
        s.rd(addr, reset)
    # random values on every input during reset
    s.add('reset', 30, 1)
    s.rd(REG['LEVELS'], 0x200000)
    reset_values(s, build)


def main(work):
    build = ft.build_of(work)
    name = ft.test_name(work)
    s = ft.Script()
    s.add('limit', 3000000)
    s.add('jitter', 30 if 'unmapped' in name else 0)
    if 'unmapped' in name:
        unmapped_accesses(s, build)
    elif 'first_access' in name:
        first_access(s, build)
    else:
        reset_values(s, build)
        access_types(s, build)
    s.save(work)
    print('%s: %d commands' % (name, len(s.lines)))
    return 0


if __name__ == '__main__':
    sys.exit(main(sys.argv[1]))
