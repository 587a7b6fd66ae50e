#!/usr/bin/env python3
# Score histogram test inputs


def tests(g):
    return {}
