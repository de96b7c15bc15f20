def figure(log, name, value, unit, target=None, detail=""):
    """Logs one measured figure as FIGURE <name> <value> <unit>, then its target and how it was measured."""
    line = f"FIGURE {name} {value:.3f} {unit}"
    if target is not None:
        line += f" target {target}"
    if detail:
        line += f" | {detail}"
    log.info(line)
