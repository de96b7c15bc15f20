# Tiles allowed over the render-time bound, as (test name, tile index), or (test name, None) for
# every tile of the test. The spec allows a tile of small triangles with five to eight external
# attributes to exceed 6 cycles a primitive.
KNOWN_OVER_BOUND = {
    ("test_attr_eight_small", None),
}
