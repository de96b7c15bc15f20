from hiz_ref import (ALWAYS, DOWN, EQUAL, FULL, GEQUAL, GREATER, KEEP, LEQUAL, LESS, NEVER,
                     NOTEQUAL, UP, ZMAX, Draw, HizModel, Prim, pixel_mask, quads_of,
                     random_fine_mask, random_gradient, random_sample_pos, split_mask)


class Block:
    def __init__(self, bx, by, cov, applied):
        self.bx, self.by, self.cov = bx, by, cov
        self.quads = quads_of(cov)
        self.applied = applied  # samples that reach the depth unit if kept


class Token:
    def __init__(self, kind, payload=None):
        self.kind, self.payload = kind, payload


class Profile:
    """Knobs of one stream. Probabilities are per draw unless named otherwise."""

    def __init__(self, **knobs):
        self.funcs = tuple(range(8))
        self.depth_en = 0.92
        self.depth_write = 0.85
        self.stencil = 0.15
        self.stencil_keep = 0.5  # both sfail and zfail keep, so the block still takes the test
        self.late = 0.15
        self.kill = 0.3          # per sample of a late draw
        self.smooth = 0.08       # per primitive
        self.msaa4 = 0.6
        self.draws = (1, 4)
        self.actions = (1, 5)
        self.layer = 0.45        # per action: a group that covers its blocks completely
        self.boundary = 0.25     # per action: a plane on a block's range edge
        self.gradients = ("flat", "flat", "mild", "steep", "extreme")
        self.step = (0, 1, 2, 50, 4000)
        self.empty = 0.02        # per block: a block with no covered sample
        self.repeat = 0.0        # per block: the same block again right behind it
        self.chain = 0.1         # per action: two halves of a layer, then blocks behind them
        for name, value in knobs.items():
            assert hasattr(self, name), name
            setattr(self, name, value)


class StreamGen:
    """Builds tiles of tokens and blocks, steering planes with a copy of the stage reference."""

    def __init__(self, rnd, profile, clear_depth, enable=1):
        self.rnd = rnd
        self.prof = profile
        self.clear_depth = clear_depth
        self.model = HizModel(enable, clear_depth)
        self.items = []

    # DRAWS

    def random_draw(self):
        rnd, prof = self.rnd, self.prof
        draw = dict(depth_func=rnd.choice(prof.funcs),
                    depth_en=int(rnd.random() < prof.depth_en),
                    depth_write=int(rnd.random() < prof.depth_write),
                    late_z=int(rnd.random() < prof.late),
                    msaa4=int(rnd.random() < prof.msaa4),
                    sample_pos=random_sample_pos(rnd))
        if rnd.random() < prof.stencil:
            keep = rnd.random() < prof.stencil_keep
            draw.update(stencil_en=1, stencil_func=rnd.randrange(8),
                        sfail=KEEP if keep else rnd.randrange(8),
                        zfail=KEEP if keep else rnd.randrange(8),
                        zpass=rnd.randrange(8), ref=rnd.randrange(256),
                        read_mask=rnd.choice((0xFF, rnd.randrange(256))),
                        write_mask=rnd.choice((0xFF, rnd.randrange(256))))
        return Draw(**draw)

    # PLANES

    def plane_through(self, depth, gx, gy, x, y, exact=False):
        """zbase with sample depth `depth` (before the clamp) at tile-local (x, y)."""
        rnd = self.rnd
        if exact:
            rounding = rnd.choice((-(1 << 15), (1 << 15) - 1))
        else:
            rounding = rnd.randrange(1 << 16) - (1 << 15)
        return (depth << 16) - gx * x - gy * y + rounding

    def flat_prim(self, depth, smooth=0):
        rnd = self.rnd
        gx = random_gradient(rnd, "flat")
        gy = random_gradient(rnd, "flat")
        cx, cy = rnd.randrange(512), rnd.randrange(512)
        return Prim(self.plane_through(depth, gx, gy, cx, cy), gx, gy, smooth)

    def edge_prim(self, draw, bx, by, smooth=0):
        """A plane whose pmin or pmax sits on, or one unit off, the block's current range edge."""
        rnd = self.rnd
        index = 4 * by + bx
        zlo, zhi = self.model.zlo[index], self.model.zhi[index]
        kind = rnd.choice(self.prof.gradients)
        gx, gy = random_gradient(rnd, kind), random_gradient(rnd, kind)
        func = draw.depth_func
        if func in (LESS, LEQUAL):
            use_min = True
        elif func in (GREATER, GEQUAL):
            use_min = False
        else:
            use_min = rnd.random() < 0.5
        edge = zhi if use_min else zlo
        target = edge + rnd.choice((-1, 0, 1))
        xb, yb = 128 * bx, 128 * by
        if use_min:
            cx = xb if gx >= 0 else xb + 127
            cy = yb if gy >= 0 else yb + 127
        else:
            cx = xb + 127 if gx >= 0 else xb
            cy = yb + 127 if gy >= 0 else yb
        return Prim(self.plane_through(target, gx, gy, cx, cy, exact=rnd.random() < 0.5),
                    gx, gy, smooth)

    def random_prim(self, smooth=0):
        rnd = self.rnd
        kind = rnd.choice(self.prof.gradients)
        gx, gy = random_gradient(rnd, kind), random_gradient(rnd, kind)
        depth = rnd.choice((rnd.randrange(ZMAX + 1), self.clear_depth + rnd.randint(-3, 3),
                            rnd.randint(-(1 << 20), 0), ZMAX + rnd.randint(0, 1 << 20)))
        return Prim(self.plane_through(depth, gx, gy, rnd.randrange(512), rnd.randrange(512)),
                    gx, gy, smooth)

    # BLOCKS

    def applied_mask(self, draw, prim, cov):
        rnd = self.rnd
        mask = cov
        if prim.smooth:
            # A later stage keeps only the pixels with a coverage value
            for i in range(8):
                for j in range(8):
                    if rnd.random() < 0.4:
                        mask &= ~pixel_mask([(i, j)])
        if draw.late_z:
            mask &= ~sum(1 << k for k in range(256) if rnd.random() < self.prof.kill)
        return mask

    def emit_block(self, draw, prim, bx, by, cov):
        block = Block(bx, by, cov, self.applied_mask(draw, prim, cov))
        self.items.append(block)
        self.model.block(draw, prim, bx, by, cov)

    def block_cov(self, draw, prim):
        if self.rnd.random() < self.prof.empty:
            return 0
        if prim.smooth:
            cov = random_fine_mask(self.rnd, False)
        else:
            cov = random_fine_mask(self.rnd, draw.msaa4)
        return cov

    def block_list(self):
        rnd = self.rnd
        count = rnd.choice((1, 2, 4, rnd.randint(1, 16), 16))
        blocks = rnd.sample([(bx, by) for by in range(4) for bx in range(4)], count)
        if rnd.random() < 0.7:
            blocks.sort(key=lambda b: (b[1], b[0]))
        return blocks

    def send_prim(self, draw, prim, blocks, covs):
        self.items.append(Token(2, prim))
        for (bx, by), cov in zip(blocks, covs):
            if self.rnd.random() < self.prof.repeat and cov not in (0, FULL):
                # The same block twice in a row, in two halves
                first = cov & self.rnd.getrandbits(256)
                if first and first != cov:
                    self.emit_block(draw, prim, bx, by, first)
                    self.emit_block(draw, prim, bx, by, cov & ~first)
                    continue
            self.emit_block(draw, prim, bx, by, cov)

    # ACTIONS

    def layer_action(self, draw, depth):
        """One to three primitives near one depth that together cover their blocks."""
        rnd = self.rnd
        parts = rnd.choice((1, 2, 2, 3))
        blocks = self.block_list()
        masks = {b: split_mask(rnd, parts, draw.msaa4) for b in blocks}
        shared = self.flat_prim(depth)
        for part in range(parts):
            prim = shared if rnd.random() < 0.5 else self.flat_prim(depth + rnd.randint(-1, 1))
            order = blocks if rnd.random() < 0.7 else rnd.sample(blocks, len(blocks))
            self.send_prim(draw, prim, order, [masks[b][part] for b in order])

    def chain_action(self, draw):
        """A layer completed in one block, then the block again one to four cycles later"""
        rnd = self.rnd
        bx, by = rnd.randrange(4), rnd.randrange(4)
        index = 4 * by + bx
        zlo, zhi = self.model.zlo[index], self.model.zhi[index]
        up = draw.depth_func in (GREATER, GEQUAL)
        if up and zlo < ZMAX:
            depth = rnd.randint(zlo + 1, ZMAX)
        elif not up and zhi > 0:
            depth = rnd.randint(0, zhi - 1)
        else:
            depth = rnd.randrange(ZMAX + 1)
        flat = Prim(self.plane_through(depth, 0, 0, 0, 0), 0, 0)
        first, second = split_mask(rnd, 2, draw.msaa4)
        again = self.block_cov(draw, flat) or FULL
        self.send_prim(draw, flat, [(bx, by)], [first])
        self.items.append(Token(2, flat))
        self.emit_block(draw, flat, bx, by, second)
        if rnd.random() < 0.5:
            self.emit_block(draw, flat, bx, by, again)
        if rnd.random() < 0.5:
            self.items.append(Token(1, draw))
        behind = depth + rnd.choice((0, 1)) * (-1 if up else 1)
        self.send_prim(draw, Prim(self.plane_through(behind, 0, 0, 0, 0), 0, 0), [(bx, by)],
                       [self.block_cov(draw, flat) or FULL])

    def boundary_action(self, draw, smooth):
        rnd = self.rnd
        bx, by = rnd.randrange(4), rnd.randrange(4)
        prim = self.edge_prim(draw, bx, by, smooth)
        blocks = [(bx, by)]
        if rnd.random() < 0.5:
            blocks += [b for b in self.block_list() if b != (bx, by)]
        self.send_prim(draw, prim, blocks, [self.block_cov(draw, prim) for _ in blocks])

    def random_action(self, draw, smooth):
        prim = self.random_prim(smooth)
        blocks = self.block_list()
        self.send_prim(draw, prim, blocks, [self.block_cov(draw, prim) for _ in blocks])

    # TILES

    def tile(self):
        rnd, prof = self.rnd, self.prof
        self.items.append(Token(0))
        self.model.tile_begin()

        # Front-to-back cursors: rising depth for down draws, falling for up draws
        start = rnd.choice((0, rnd.randrange(ZMAX + 1), ZMAX // 2))
        cursor = {DOWN: start, UP: ZMAX - start}
        for _ in range(rnd.randint(*prof.draws)):
            draw = self.random_draw()
            self.items.append(Token(1, draw))
            for _ in range(rnd.randint(*prof.actions)):
                smooth = int(rnd.random() < prof.smooth)
                choice = rnd.random()
                if choice < prof.layer and not smooth:
                    direction = UP if draw.depth_func in (GREATER, GEQUAL) else DOWN
                    step = rnd.choice(prof.step)
                    cursor[direction] += step if direction == DOWN else -step
                    if draw.depth_func in (EQUAL, NOTEQUAL, ALWAYS, NEVER) and rnd.random() < 0.5:
                        depth = rnd.choice((self.clear_depth, cursor[DOWN], cursor[UP]))
                    else:
                        depth = cursor[direction]
                    self.layer_action(draw, depth)
                elif choice < prof.layer + prof.boundary:
                    self.boundary_action(draw, smooth)
                elif choice < prof.layer + prof.boundary + prof.chain:
                    self.chain_action(draw)
                else:
                    self.random_action(draw, smooth)
        self.items.append(Token(4))

    def stream(self, tiles):
        for _ in range(tiles):
            self.tile()
        return self.items
