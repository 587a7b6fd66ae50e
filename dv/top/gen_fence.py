#!/usr/bin/env python3
# Engine fencing test inputs


def tests(g):
    return {}
